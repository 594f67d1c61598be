// Otley-DC PTP time domain tests

// PTP_EN of the block under test
function automatic bit ptp_build();
  return PTP_EN;
endfunction

localparam logic [31:0] PTP_TRIM_MAX = 32'(TRIM_CLAMP_MAX);
localparam logic [31:0] PTP_TRIM_MIN = -32'(TRIM_CLAMP_MAX);
localparam logic [95:0] PTP_TICK = {64'd1, NOMINAL_FRAC};

// Words of the PTP block that a host or datagram can reach
localparam logic [11:0] PTP_WORDS[16] = '{
    REG_PTP_CTRL,
    REG_PTP_TRIM,
    REG_PTP_TIME_LO,
    REG_PTP_TIME_HI,
    REG_PTP_TIME_FRAC,
    REG_PTP_LOAD_LO,
    REG_PTP_LOAD_HI,
    REG_PTP_STEP_LO,
    REG_PTP_STEP_HI,
    REG_PAIR_STATUS,
    REG_PAIR_ARM,
    REG_PAIR_SYS_LO,
    REG_PAIR_SYS_HI,
    REG_PAIR_PTP_LO,
    REG_PAIR_PTP_HI,
    REG_PAIR_FRAC
};

bit              ptp_watch_on = 1'b0;
int unsigned     ptp_dg_bytes_checked;
longint unsigned ptp_rises[$];
logic            ptp_sync0_last;
longint unsigned ptp_last_end;
longint unsigned ptp_last_sof;

bit              ptp_monitor_on = 1'b0;

// Give the pair model o_sync0 of every clock out of reset, and note each rise
task automatic ptp_monitor();
  forever begin
    @(posedge clk);
    if (ptp_watch_on && hmodel != null && tb_if.rst_n === 1'b1) begin
      hmodel.ptp.sync0_sample(tb_if.cycle + 1, tb_if.sync0);
      if (tb_if.sync0 === 1'b1 && ptp_sync0_last !== 1'b1) ptp_rises.push_back(tb_if.cycle + 1);
    end
    ptp_sync0_last = tb_if.sync0;
  end
endtask

// Start the monitor from the first PTP test rather than as an always block,
// which would move the random seeds of every other test's threads
task automatic ptp_monitor_start();
  if (ptp_monitor_on) return;
  ptp_monitor_on = 1'b1;
  fork
    ptp_monitor();
  join_none
endtask

task automatic ptp_start();
  ptp_watch_on = 1'b0;
  ptp_monitor_start();
  host_start();
  ptp_dg_bytes_checked = 0;
  ptp_last_end = 0;
  ptp_last_sof = 0;
  ptp_rises.delete();
  ptp_watch_on = 1'b1;
  chk.note($sformatf("PTP_EN %0d", ptp_build()));
endtask

// Stop the o_sync0 samples; a SYNC0 arm left waiting is then not checked
function automatic void ptp_unwatch();
  ptp_watch_on = 1'b0;
  hmodel.ptp.sync0_watched = 1'b0;
endfunction

task automatic ptp_finish();
  chk.note($sformatf(
           "%0d pairs taken (%0d at SYNC0), %0d arms not accepted, %0d STALE sets, %0d datagram bytes",
           hmodel.ptp.captures,
           hmodel.ptp.sync0_captures,
           hmodel.ptp.arms_dropped,
           hmodel.ptp.stale_sets,
           ptp_dg_bytes_checked
           ));
  ptp_unwatch();
  host_finish();
endtask

// Read the whole PTP time, low word first
task automatic ptp_read_time(input string what = "", input bit frac_first = 1'b0);
  host_read_only(REG_PTP_TIME_LO, what);
  if (frac_first) begin
    host_read_only(REG_PTP_TIME_FRAC, what);
    host_read_only(REG_PTP_TIME_HI, what);
  end else begin
    host_read_only(REG_PTP_TIME_HI, what);
    host_read_only(REG_PTP_TIME_FRAC, what);
  end
endtask

// Read the pair block as the host does, status first
task automatic ptp_read_pair(input string what = "");
  host_read_only(REG_PAIR_STATUS, {what, " PAIR_STATUS"});
  host_read_only(REG_PAIR_SYS_LO, {what, " PAIR_SYS"});
  host_read_only(REG_PAIR_SYS_HI, {what, " PAIR_SYS"});
  host_read_only(REG_PAIR_PTP_LO, {what, " PAIR_PTP"});
  host_read_only(REG_PAIR_PTP_HI, {what, " PAIR_PTP"});
  host_read_only(REG_PAIR_FRAC, {what, " PAIR_FRAC"});
endtask

// PAIR_STATUS against an expected value as well as against the model
task automatic ptp_expect_status(logic [4:0] expected, string what);
  logic [31:0] data;
  host_read(REG_PAIR_STATUS, data, {what, " PAIR_STATUS"});
  if (ptp_build())
    chk.check_eq({what, ": PAIR_STATUS {TRIGGER, MODE, STALE, VALID, ARMED}"}, data, 32'(expected));
endtask

// Bit 17 of IRQ_STATUS alone, for runs in which other sources are not modeled
task automatic ptp_irq_pair_bit(string what);
  logic [31:0] data;
  logic [31:0] expected;
  logic        err;
  apb.read(REG_IRQ_STATUS, data, err);
  hmodel.settle(apb.last.done_edge - 1);
  expected = 32'(hmodel.irq_status);
  chk.check_eq({what, ": IRQ_PAIR in IRQ_STATUS"}, data[IRQ_PAIR], expected[IRQ_PAIR]);
endtask

// Host write of a 64-bit register whose high word is on the path in clock x
task automatic ptp_write64_at(longint unsigned x, logic [11:0] addr, logic [63:0] data,
                              input string what = "");
  host_write(addr, data[31:0], 4'hF, what);
  latch_write_at(x, addr + 12'h4, data[63:32], 4'hF, what);
endtask

task automatic ptp_arm(bit mode, input string what = "");
  host_write(REG_PAIR_ARM, {31'h0, mode}, 4'h1, what);
endtask

task automatic ptp_set_owner(bit datagrams);
  host_write(REG_PTP_CTRL, {23'h0, datagrams, 8'h0}, 4'h2, "PAIR_DG");
endtask

// Open a frame no earlier than 44 clocks after the last frame end and 86
// clocks after the last port-0 start of frame, which keeps the byte
// interface's spacing

task automatic ptp_open_frame();
  clk_rst.drive_point();
  while (tb_if.cycle + 1 < ptp_last_end + 44 || tb_if.cycle + 1 < ptp_last_sof + 86)
    clk_rst.clocks(1);
  ptp_last_sof = tb_if.cycle + 1;
  host_open_frame();
endtask

// Good or bad frame end at the next edge
task automatic ptp_frame_end(bit ok, output longint unsigned frame_end);
  clk_rst.drive_point();
  frame_end = tb_if.cycle + 1;
  ptp_last_end = frame_end;
  tb_if.dg_frame_end = 1'b1;
  tb_if.dg_frame_ok = ok;
  hmodel.dg_frame_end(ok, frame_end);
  clk_rst.clocks(1);
  tb_if.dg_frame_end = 1'b0;
  tb_if.dg_frame_ok = 1'b0;
endtask

task automatic ptp_good_end();
  longint unsigned frame_end;
  ptp_frame_end(1'b1, frame_end);
endtask

// Datagram read strobes on consecutive clocks, each byte checked against the
// model at its return. The group a byte is served from is valued one clock
// after its path clock, when every host write of earlier clocks is known.
task automatic ptp_dg_read(logic [11:0] addrs[$], string what);
  longint unsigned strobe_edges[$];
  longint unsigned serve_edges [$];
  logic [63:0]     group_at    [longint unsigned];
  logic [11:3]     group_of    [longint unsigned];
  fork
    begin
      longint unsigned last_path;
      logic [11:3]     last_group;
      last_path  = 0;
      last_group = '0;
      foreach (addrs[i]) begin
        longint unsigned path;
        clk_rst.drive_point();
        strobe_edges.push_back(tb_if.cycle + 1);
        path = hmodel.dg_read_strobe(addrs[i], tb_if.cycle + 1);
        if (path != 0) begin
          last_path = path;
          last_group = addrs[i][11:3];
          group_of[path] = addrs[i][11:3];
        end
        chk.check(last_path != 0 && last_group == addrs[i][11:3],
                  $sformatf("%s: byte 0x%03h is served by a group read", what, addrs[i]));
        serve_edges.push_back(last_path);
        tb_if.dg_valid = 1'b1;
        tb_if.dg_read  = 1'b1;
        tb_if.dg_write = 1'b0;
        tb_if.dg_addr  = addrs[i];
        clk_rst.clocks(1);
      end
      tb_if.dg_valid = 1'b0;
      tb_if.dg_read  = 1'b0;
    end
    begin
      int unsigned index;
      index = 0;
      repeat (addrs.size() + DG_RD_LATENCY + 4) begin
        @(posedge clk);
        if (group_of.exists(tb_if.cycle))
          group_at[tb_if.cycle] = hmodel.peek_group(group_of[tb_if.cycle], tb_if.cycle);
        if (index < strobe_edges.size() &&
            tb_if.cycle + 1 == strobe_edges[index] + DG_RD_LATENCY) begin
          logic [7:0] expected;
          expected = group_at[serve_edges[index]][8*addrs[index][2:0]+:8];
          chk.check(tb_if.dg_rvalid === 1'b1 && tb_if.dg_rdata === expected, $sformatf(
                    "%s: datagram byte 0x%03h read in clock %0d: rvalid %b data 0x%02h, expected 0x%02h",
                    what,
                    addrs[index],
                    serve_edges[index],
                    tb_if.dg_rvalid,
                    tb_if.dg_rdata,
                    expected
                    ));
          ptp_dg_bytes_checked++;
          index++;
        end else begin
          chk.check(tb_if.dg_rvalid === 1'b0, $sformatf(
                    "%s: o_dg_rvalid without a strobe at edge %0d", what, tb_if.cycle + 1));
        end
      end
      chk.check_eq({what, ": datagram bytes returned"}, index, addrs.size());
    end
  join
endtask

// Datagram read of consecutive bytes
task automatic ptp_dg_read_range(logic [11:0] first, int unsigned count, string what);
  logic [11:0] addrs[$];
  for (int unsigned n = 0; n < count; n++) addrs.push_back(first + 12'(n));
  ptp_dg_read(addrs, what);
endtask

// A frame that stages a pair arm and optionally OFFSET bytes, ended good or
// bad. Returns the frame end edge F.
task automatic ptp_dg_arm_frame(bit mode, bit ok, output longint unsigned frame_end,
                                input logic [63:0] offset_value = '0, input bit with_offset = 1'b0);
  ptp_open_frame();
  if (with_offset) for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), offset_value[8*b+:8]);
  host_dg_write(REG_PAIR_ARM, {7'h0, mode});
  ptp_frame_end(ok, frame_end);
endtask

// PTP time over a millisecond at trim zero and at each clamp
localparam longint unsigned PTP_MS_CLOCKS = 533_334;

task automatic ptp_rate_segment(string what);
  longint unsigned first;
  first = tb_if.cycle;
  while (tb_if.cycle < first + PTP_MS_CLOCKS) begin
    clk_rst.clocks(4000 + $urandom_range(0, 7));
    ptp_read_time(what, tb_if.cycle[0]);
  end
  chk.note($sformatf("%s: PTP time compared over %0d clocks", what, tb_if.cycle - first));
endtask

// PTP_TRIM against the clamp of the specification as well as the model
task automatic ptp_expect_trim(logic [31:0] expected, string what);
  logic [31:0] data;
  host_read(REG_PTP_TRIM, data, what);
  if (ptp_build()) chk.check_eq(what, data, expected);
endtask

task automatic ptp_rate();
  logic [31:0] trims[$];
  ptp_start();
  chk.note("PTP time after reset, trim zero");
  ptp_read_time("after reset");
  host_read_only(REG_PTP_TRIM, "PTP_TRIM after reset");
  ptp_rate_segment("trim zero");

  chk.note("trim writes saturated from beyond each clamp");
  trims = '{
      PTP_TRIM_MAX + 1,
      32'h7FFF_FFFF,
      PTP_TRIM_MIN - 1,
      32'h8000_0000,
      PTP_TRIM_MAX,
      PTP_TRIM_MIN,
      32'hFFFF_FFFF,
      32'h0012_3456
  };
  foreach (trims[i]) begin
    host_write(REG_PTP_TRIM, trims[i], 4'hF, "PTP_TRIM");
    host_read_only(REG_PTP_TRIM, "PTP_TRIM read back");
    ptp_read_time("after the trim write");
    clk_rst.clocks(300);
    ptp_read_time("300 clocks after the trim write");
  end
  chk.note("byte strobes of PTP_TRIM count missing bytes as zero");
  host_write(REG_PTP_TRIM, 32'hFFFF_FFFF, 4'h1, "PTP_TRIM byte 0");
  host_read_only(REG_PTP_TRIM, "PTP_TRIM byte 0");
  host_write(REG_PTP_TRIM, 32'hFFFF_FFFF, 4'h8, "PTP_TRIM byte 3");
  host_read_only(REG_PTP_TRIM, "PTP_TRIM byte 3");
  host_write(REG_PTP_TRIM, 32'h0000_0000, 4'h0, "PTP_TRIM no strobe");
  host_read_only(REG_PTP_TRIM, "PTP_TRIM unchanged");
  host_write(REG_PTP_TRIM, 32'h0000_0000, 4'hF, "PTP_TRIM zero");
  ptp_read_time("trim zero again");

  chk.note("the system trim does not move PTP time");
  host_read_only(REG_TRIM, "TRIM");

  chk.note("upper clamp from a write beyond it");
  host_write(REG_PTP_TRIM, 32'h0FFF_FFFF, 4'hF, "PTP_TRIM beyond the upper clamp");
  ptp_expect_trim(32'd4_026_531, "PTP_TRIM at the upper clamp");
  ptp_rate_segment("upper clamp");

  chk.note("lower clamp from a write beyond it");
  host_write(REG_PTP_TRIM, 32'hF000_0001, 4'hF, "PTP_TRIM beyond the lower clamp");
  ptp_expect_trim(-32'sd4_026_531, "PTP_TRIM at the lower clamp");
  ptp_rate_segment("lower clamp");
  host_read_time("system time unmoved by the PTP trim");
  ptp_finish();
endtask

// Side of the low word's wrap on which the last PTP request landed: +1 with
// the low word and fraction at most two ticks below the wrap, -1 with them at
// most two ticks past it, 0 otherwise
function automatic int ptp_wrap_side();
  longint unsigned strobe;
  logic [95:0] held;
  logic [63:0] below;
  strobe = hmodel.ptp.counter.strobe_edges[$];
  held = hmodel.ptp.counter.at(strobe - 1);
  below = -held[63:0];
  if (below != 0 && below <= 2 * PTP_TICK[63:0]) return 1;
  if (held[63:0] < 2 * PTP_TICK[63:0]) return -1;
  return 0;
endfunction

// PTP loads and steps near the low word's wrap, back to back, and beside
// system steps
task automatic ptp_load_step();
  logic            [63:0] steps[8];
  longint unsigned        frame_end;
  apb_result_t            result;
  steps = '{
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h1,
      64'h1_0000_0000,
      64'hFFFF_FFFF_0000_0000,
      64'hFFFF_FFFF,
      64'hFFFF_FFFF_0000_0001,
      64'h8000_0000_0000_0000,
      64'h0
  };
  ptp_start();
  host_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, "every interrupt enabled");
  foreach (steps[s]) begin
    int unsigned below;
    int unsigned past;
    if (s == 7) steps[7] = {$urandom, $urandom};
    chk.note($sformatf("PTP step by 0x%016h near the low-word wrap", steps[s]));
    below = 0;
    past  = 0;
    for (int j = 0; j < 24; j++) begin
      host_write64(REG_PTP_LOAD_LO, 64'h0000_0007_0000_0000 - 64'(j) - 64'd4, "PTP load");
      host_write64(REG_PTP_STEP_LO, steps[s], "PTP step");
      if (ptp_build() && ptp_wrap_side() > 0) below++;
      if (ptp_build() && ptp_wrap_side() < 0) past++;
      clk_rst.clocks(j % 3);
      ptp_read_time("after the step", j[0]);
    end
    chk.note($sformatf("%0d steps landed within two ticks below the wrap, %0d within two past it",
                       below, past));
    if (ptp_build())
      chk.check(below != 0 && past != 0, $sformatf(
                "steps by 0x%016h landed on both sides of the low word's wrap", steps[s]));
  end
  host_read_only(REG_IRQ_STATUS, "no IRQ_STEP from PTP steps");

  chk.note("PTP loads that land just before the low-word wrap");
  for (int j = 0; j < 24; j++) begin
    host_write64(REG_PTP_LOAD_LO, 64'h0000_1234_FFFF_FFFF - 64'(j), "PTP load in the carry window");
    clk_rst.clocks($urandom_range(0, 4));
    ptp_read_time("carry window", j[0]);
  end

  chk.note("zero steps, high words alone and strobes");
  host_write64(REG_PTP_STEP_LO, 64'h0, "zero PTP step");
  host_write(REG_PTP_STEP_HI, 32'h0, 4'h0, "PTP_STEP_HI without strobes");
  host_write(REG_PTP_STEP_LO, 32'h0000_0040, 4'hF, "PTP_STEP_LO");
  host_write(REG_PTP_STEP_HI, 32'hFFFF_FFFF, 4'h0, "PTP_STEP_HI without strobes takes the low word");
  host_write(REG_PTP_STEP_HI, 32'h0000_0002, 4'hF, "PTP_STEP_HI alone");
  host_write(REG_PTP_LOAD_HI, 32'h0000_0003, 4'h1, "PTP_LOAD_HI alone");
  host_write(REG_PTP_LOAD_LO, 32'h5566_7788, 4'h5, "PTP_LOAD_LO strobes");
  host_write(REG_PTP_LOAD_HI, 32'h99AA_BBCC, 4'hA, "PTP_LOAD_HI strobes");
  ptp_read_time("after strobed writes");
  host_write64(REG_PTP_LOAD_LO, 64'h0, "PTP load of zero");
  clk_rst.clocks(3);
  ptp_read_time("after the load of zero");

  chk.note("requests on back-to-back accesses");
  for (int j = 0; j < 12; j++) begin
    host_write(REG_PTP_LOAD_HI, 32'h0000_0009, 4'hF, "PTP_LOAD_HI");
    host_write(REG_PTP_STEP_HI, 32'h0000_0001 + 32'(j), 4'hF, "PTP_STEP_HI right after");
    host_write(REG_PTP_STEP_HI, 32'hFFFF_FFFF, 4'hF, "PTP_STEP_HI again");
    host_read_only(REG_PTP_TIME_LO, "LO during the landings");
    host_read_only(REG_PTP_TIME_HI, "HI during the landings");
    clk_rst.clocks(j % 4);
    ptp_read_time("after back-to-back requests");
  end

  chk.note("system and PTP requests on neighbouring path clocks");
  for (int j = 0; j < 8; j++) begin
    host_write(REG_STEP_LO, 32'h0000_0100, 4'hF, "STEP_LO");
    host_write(REG_PTP_STEP_LO, 32'h0000_0200, 4'hF, "PTP_STEP_LO");
    host_write(REG_STEP_HI, 32'h0000_0000, 4'hF, "STEP_HI");
    host_write(REG_PTP_STEP_HI, 32'h0000_0001, 4'hF, "PTP_STEP_HI");
    clk_rst.clocks(j % 3);
    ptp_read_time("PTP time beside a system step");
    host_read_time("system time beside a PTP step");
  end

  // A load shows its landing clock in every later read, where a step does not
  for (int load = 0; load < 2; load++) begin
    logic [11:0] request;
    int unsigned ptp_first;
    int unsigned ptp_second;
    request = load ? REG_PTP_LOAD_LO : REG_PTP_STEP_LO;
    chk.note($sformatf("a PTP %s placed around a datagram OFFSET commit", load ? "load" : "step"));
    ptp_first  = 0;
    ptp_second = 0;
    for (int shift = -1; shift <= 3; shift++) begin
      ptp_open_frame();
      for (int b = 0; b < 8; b++)
        host_dg_write(REG_OFFSET_LO + 12'(b), 8'(shift + 5 + 3 * b + 40 * load));
      host_write(request, 32'h0000_1111, 4'hF, "low word");
      clk_rst.drive_point();
      frame_end = tb_if.cycle + 1 + 6;
      fork
        begin
          clk_rst.before_edge(longint'(frame_end) + shift);
          apb.access(1'b1, request + 12'h4, 32'(load * (shift + 8)), 4'hF, result);
        end
        begin
          clk_rst.before_edge(frame_end);
          ptp_good_end();
        end
      join
      host_check_write(result, $sformatf("high word at F%s", host_rel(shift)));
      host_wait_known();
      ptp_read_time("after the commit");
      host_read_time("after the commit");

      // Tell which strobe came first when they fall in neighbouring clocks
      if (ptp_build()) begin
        longint unsigned sys_strobe;
        longint unsigned ptp_strobe;
        sys_strobe = hmodel.time_base.strobe_edges[$];
        ptp_strobe = hmodel.ptp.counter.strobe_edges[$];
        chk.note($sformatf("PTP strobe in clock %0d, offset step strobe in clock %0d", ptp_strobe,
                           sys_strobe));
        if (ptp_strobe + 1 == sys_strobe) ptp_first++;
        if (sys_strobe + 1 == ptp_strobe) ptp_second++;
      end
    end
    if (ptp_build())
      chk.check(ptp_first != 0 && ptp_second != 0,
                "PTP and offset step strobes fell in neighbouring clocks in both orders");
  end
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP from the system steps only");
  ptp_finish();
endtask

// 64-bit accesses of the PTP block interleaved with those of other registers
task automatic ptp_access_mix();
  ptp_start();
  host_write64(REG_LOAD_LO, 64'h0000_0021_FFFF_FF00, "system load near the wrap");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0042_FFFF_FF40, "PTP load near the wrap");

  chk.note("PTP_STEP_LO, an OFFSET pair, PTP_STEP_HI");
  host_write(REG_PTP_STEP_LO, 32'h8765_4321, 4'hF, "PTP_STEP_LO");
  host_write(REG_OFFSET_LO, 32'h0000_1000, 4'hF, "OFFSET_LO");
  host_write(REG_OFFSET_HI, 32'h0000_0000, 4'hF, "OFFSET_HI");
  host_write(REG_PTP_STEP_HI, 32'h0000_0001, 4'hF, "PTP_STEP_HI");
  host_wait_known();
  ptp_read_time("PTP time stepped by the whole value");
  host_read_time("system time stepped by the offset");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI");

  chk.note("OFFSET_LO, a PTP_STEP pair, OFFSET_HI");
  host_write(REG_OFFSET_LO, 32'h0000_2000, 4'hF, "OFFSET_LO");
  host_write(REG_PTP_STEP_LO, 32'h0000_0300, 4'hF, "PTP_STEP_LO");
  host_write(REG_PTP_STEP_HI, 32'h0000_0002, 4'hF, "PTP_STEP_HI");
  host_write(REG_OFFSET_HI, 32'h0000_0001, 4'hF, "OFFSET_HI");
  host_wait_known();
  ptp_read_time("PTP time after the inner pair");
  host_read_time("system time after the outer pair");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO of the outer pair");

  chk.note("LOAD_LO, a PTP_LOAD pair, LOAD_HI, and the reverse");
  host_write(REG_LOAD_LO, 32'hFFFF_FF80, 4'hF, "LOAD_LO");
  host_write(REG_PTP_LOAD_LO, 32'hFFFF_FFA0, 4'hF, "PTP_LOAD_LO");
  host_write(REG_PTP_LOAD_HI, 32'h0000_0005, 4'hF, "PTP_LOAD_HI");
  host_write(REG_LOAD_HI, 32'h0000_0006, 4'hF, "LOAD_HI");
  clk_rst.clocks(3);
  ptp_read_time("PTP load");
  host_read_time("system load");
  host_write(REG_PTP_LOAD_LO, 32'hFFFF_FFB0, 4'hF, "PTP_LOAD_LO");
  host_write(REG_LOAD_LO, 32'hFFFF_FF90, 4'hF, "LOAD_LO");
  host_write(REG_LOAD_HI, 32'h0000_0007, 4'hF, "LOAD_HI");
  host_write(REG_PTP_LOAD_HI, 32'h0000_0008, 4'hF, "PTP_LOAD_HI");
  clk_rst.clocks(3);
  ptp_read_time("PTP load around a system load");
  host_read_time("system load inside a PTP load");

  chk.note("PTP_TIME_LO, a SYSTIME pair, PTP_TIME_HI across both wraps");
  for (int n = 0; n < 6; n++) begin
    host_write64(REG_PTP_LOAD_LO, 64'h0000_0010_FFFF_FFC0 + 64'(8 * n), "PTP load near the wrap");
    host_write64(REG_LOAD_LO, 64'h0000_0020_FFFF_FFC0 + 64'(8 * n), "system load near the wrap");
    clk_rst.clocks(3);
    host_read_only(REG_PTP_TIME_LO, "PTP_TIME_LO");
    clk_rst.clocks(10);
    host_read_only(REG_SYSTIME_LO, "SYSTIME_LO");
    clk_rst.clocks(10);
    host_read_only(REG_SYSTIME_HI, "SYSTIME_HI");
    host_read_only(REG_SYSTIME_FRAC, "SYSTIME_FRAC");
    clk_rst.clocks(10);
    host_read_only(REG_PTP_TIME_HI, "PTP_TIME_HI of the first read");
    host_read_only(REG_PTP_TIME_FRAC, "PTP_TIME_FRAC of the first read");
  end

  chk.note("SYSTIME_LO, a PTP_TIME pair, SYSTIME_HI");
  for (int n = 0; n < 6; n++) begin
    host_write64(REG_PTP_LOAD_LO, 64'h0000_0030_FFFF_FFC0 + 64'(8 * n), "PTP load near the wrap");
    host_write64(REG_LOAD_LO, 64'h0000_0040_FFFF_FFC0 + 64'(8 * n), "system load near the wrap");
    clk_rst.clocks(3);
    host_read_only(REG_SYSTIME_LO, "SYSTIME_LO");
    clk_rst.clocks(10);
    host_read_only(REG_PTP_TIME_LO, "PTP_TIME_LO");
    clk_rst.clocks(10);
    host_read_only(REG_PTP_TIME_HI, "PTP_TIME_HI");
    clk_rst.clocks(10);
    host_read_only(REG_SYSTIME_HI, "SYSTIME_HI of the first read");
    host_read_only(REG_SYSTIME_FRAC, "SYSTIME_FRAC of the first read");
    host_read_only(REG_PTP_TIME_FRAC, "PTP_TIME_FRAC of the inner read");
  end

  chk.note("within the PTP set a low-word read of PAIR_SYS replaces the snapshot");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0050_FFFF_FFC0, "PTP load near the wrap");
  ptp_arm(PAIR_NOW, "NOW arm");
  host_read_only(REG_PTP_TIME_LO, "PTP_TIME_LO");
  host_read_only(REG_PAIR_SYS_LO, "PAIR_SYS_LO");
  clk_rst.clocks(40);
  host_read_only(REG_PTP_TIME_HI, "PTP_TIME_HI is current");
  host_read_only(REG_PAIR_SYS_HI, "PAIR_SYS_HI from its snapshot");
  host_read_only(REG_PAIR_SYS_HI, "second PAIR_SYS_HI is current");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO");
  host_read_only(REG_PAIR_PTP_LO, "PAIR_PTP_LO");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI from the first snapshot");
  host_read_only(REG_PAIR_PTP_HI, "PAIR_PTP_HI from the second snapshot");

  chk.note("within the PTP set a low-word write displaces the staging");
  host_write(REG_PTP_STEP_LO, 32'h0000_7777, 4'hF, "PTP_STEP_LO");
  host_write(REG_PTP_LOAD_LO, 32'h0000_8888, 4'hF, "PTP_LOAD_LO displaces it");
  host_write(REG_PTP_STEP_HI, 32'h0000_0001, 4'hF, "PTP_STEP_HI alone");
  clk_rst.clocks(3);
  ptp_read_time("after the high word alone");
  host_write(REG_PTP_LOAD_HI, 32'h0000_0033, 4'hF, "PTP_LOAD_HI with the staged word");
  clk_rst.clocks(3);
  ptp_read_time("after the load");
  host_write(REG_PTP_STEP_LO, 32'h0000_0999, 4'hF, "PTP_STEP_LO");
  host_write(REG_PTP_TIME_LO, 32'h1234_5678, 4'hF, "PTP_TIME_LO write displaces it");
  host_write(REG_PTP_STEP_HI, 32'h0000_0000, 4'hF, "PTP_STEP_HI of zero alone");
  clk_rst.clocks(3);
  ptp_read_time("after the displaced staging");
  host_write(REG_STEP_LO, 32'h0000_0444, 4'hF, "STEP_LO");
  host_write(REG_PTP_TIME_LO, 32'h1234_5678, 4'hF, "PTP_TIME_LO write leaves the other set");
  host_write(REG_STEP_HI, 32'h0000_0000, 4'hF, "STEP_HI with its low word");
  clk_rst.clocks(3);
  host_read_time("system step with the staged word");
  ptp_finish();
endtask

// Pairs taken by NOW arms, read by APB and by datagram
task automatic ptp_pair_now();
  ptp_start();
  ptp_read_pair("after reset");
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR, 4'hF, "IRQ_PAIR enabled");
  host_write64(REG_PTP_LOAD_LO, 64'h1234_5678_9ABC_DEF0, "PTP load");
  host_write(REG_PTP_TRIM, 32'h0001_0000, 4'hF, "PTP_TRIM");

  chk.note("NOW arm by the host");
  ptp_arm(PAIR_NOW, "NOW");
  ptp_expect_status(5'b00010, "after a NOW arm");
  ptp_read_pair("NOW pair");
  host_read_only(REG_IRQ_STATUS, "IRQ_PAIR set");
  host_write(REG_IRQ_STATUS, 32'(1) << IRQ_PAIR, 4'hF, "clear IRQ_PAIR");
  host_read_only(REG_IRQ_STATUS, "IRQ_PAIR cleared");

  chk.note("NOW arms in a row, each with a new pair");
  for (int n = 0; n < 6; n++) begin
    clk_rst.clocks($urandom_range(0, 40));
    host_write(REG_PAIR_ARM, 32'hFFFF_FFFE, 4'hF, "NOW arm with the upper bits set");
    ptp_read_pair("NOW pair");
  end

  chk.note("a write without the strobe of byte 0 is no arm");
  host_write(REG_PAIR_ARM, 32'h0000_0001, 4'hE, "PAIR_ARM without byte 0");
  ptp_expect_status(5'b00010, "after a write without byte 0");

  chk.note("a SYNC0 arm with SYNC0 stopped waits, and a NOW arm replaces it");
  ptp_arm(PAIR_SYNC0, "SYNC0");
  ptp_expect_status(5'b01001, "SYNC0 arm waiting");
  ptp_read_pair("while armed");
  clk_rst.clocks(200);
  ptp_expect_status(5'b01001, "SYNC0 arm still waiting");
  ptp_arm(PAIR_NOW, "NOW replaces the SYNC0 arm");
  ptp_expect_status(5'b00010, "after the NOW arm");
  ptp_read_pair("NOW pair after the SYNC0 arm");
  ptp_arm(PAIR_SYNC0, "SYNC0 again");
  ptp_arm(PAIR_SYNC0, "SYNC0 while armed");
  ptp_expect_status(5'b01001, "SYNC0 arm after SYNC0 arm");
  ptp_arm(PAIR_NOW, "NOW");

  chk.note("datagram reads of the whole pair block and of PTP time");
  ptp_open_frame();
  ptp_dg_read_range(REG_PAIR_STATUS, 32, "pair block");
  ptp_dg_read_range(REG_PTP_TIME_LO, 8, "PTP_TIME");
  ptp_dg_read_range(REG_PTP_TIME_FRAC, 8, "PTP_TIME_FRAC group");
  ptp_dg_read_range(REG_PTP_CTRL, 8, "PTP_CTRL and PTP_TRIM");
  ptp_good_end();
  host_read_only(REG_IRQ_STATUS, "IRQ_STATUS");
  ptp_finish();
endtask

// SYNC0 arms with SYNC0 stopped, running, deactivated and in the clock of a rise
localparam logic [31:0] PTP_SYNC_CYCLE = 32'd4000;
localparam logic [31:0] PTP_SYNC_WIDTH = 32'd400;
logic [63:0] ptp_sync_start;

task automatic ptp_sync_activate(string what);
  logic [95:0] now;
  now = hmodel.time_base.at(tb_if.cycle + 1);
  ptp_sync_start = now[95:32] + 64'd3000;
  host_write(REG_SYNC0_CYCLE, PTP_SYNC_CYCLE, 4'hF, "SYNC0_CYCLE");
  host_write(REG_SYNC0_WIDTH, PTP_SYNC_WIDTH, 4'hF, "SYNC0_WIDTH");
  host_write64(REG_SYNC0_START_LO, ptp_sync_start, "SYNC0_START");
  host_write(REG_SYNC_CTRL, 32'h1, 4'hF, {what, ": SYNC_CTRL ACT0"});
endtask

task automatic ptp_sync_stop(string what);
  host_write(REG_SYNC_CTRL, 32'h0, 4'hF, {what, ": SYNC_CTRL clear"});
endtask

// First o_sync0 rise after clock x
task automatic ptp_rise_after(longint unsigned x, output longint unsigned k,
                              input int unsigned limit = 20_000);
  k = 0;
  repeat (limit) begin
    foreach (ptp_rises[i]) if (ptp_rises[i] > x) begin
      k = ptp_rises[i];
      break;
    end
    if (k != 0) break;
    clk_rst.clocks(1);
  end
  chk.check(k != 0, $sformatf("o_sync0 rose after clock %0d", x));
  clk_rst.clocks(4);
endtask

// The SYNC0 target of a pair taken at a rise: T(k) lies above a target and
// at most two ticks after it, less a system step that lands in clock k
task automatic ptp_check_sync0_pair(string what, input logic [63:0] landed = 64'h0);
  logic [95:0] sys;
  logic [95:0] lead;
  logic [63:0] target;
  longint unsigned k;
  hmodel.settle(tb_if.cycle);
  k = hmodel.ptp.capture_clock;
  sys = hmodel.time_base.at(k) - {landed, 32'h0};
  target = ptp_sync_start + ((sys[95:32] - ptp_sync_start) / PTP_SYNC_CYCLE) * PTP_SYNC_CYCLE;
  lead = sys - {target, 32'h0};
  if (lead == 0) lead = sys - {target - PTP_SYNC_CYCLE, 32'h0};
  chk.check(hmodel.ptp.trigger && lead != 0 && lead <= 2 * PTP_TICK, $sformatf(
            "%s: pair of clock %0d at system time %0h is %0h after the target %0d ns",
            what,
            k,
            sys,
            lead,
            target
            ));
endtask

// Clocks from one SYNC0 rise to the next, rounded down. Three cycles of
// 4,000 ns are exactly 6,400 clocks at trim zero, so a rise lies 6,400
// clocks after the rise three before it.
localparam longint unsigned PTP_SYNC_CLOCKS = longint'(PTP_SYNC_CYCLE) * 8 / 15;
localparam longint unsigned PTP_SYNC_3_CLOCKS = longint'(PTP_SYNC_CYCLE) * 3 * 8 / 15;

function automatic longint unsigned ptp_next_rise(longint unsigned rise);
  foreach (ptp_rises[i]) if (ptp_rises[i] == rise && i >= 2) return ptp_rises[i-2] + PTP_SYNC_3_CLOCKS;
  return rise + PTP_SYNC_CLOCKS;
endfunction

// A SYNC0 arm taken at a rise with a load or step whose strobe falls delta
// clocks from that rise. A PTP strobe leaves the rise in place. A system
// strobe in the clock before the rise drops it, because the output would
// change at the end of the strobe clock (the specification, section SYNC
// generator, subsection Steps), so the arm is taken at a later rise. In the
// clock of the rise the output has already changed, and the pair holds the
// stepped system time.
task automatic ptp_sync0_near_strobe(logic [11:0] request, logic [63:0] value, int delta,
                                     string kind);
  longint unsigned rise;
  longint unsigned planned;
  longint unsigned taken;
  bit              system;
  string           what;
  system = request == REG_STEP_LO;
  what = $sformatf("%s strobe at the rise%s", kind, host_rel(delta));
  ptp_rise_after(tb_if.cycle, rise);
  planned = ptp_next_rise(rise);
  ptp_arm(PAIR_SYNC0, {what, ": SYNC0 arm"});
  ptp_write64_at(longint'(planned) + delta - 3, request, value, what);
  ptp_rise_after(rise, taken);
  if (ptp_build()) begin
    longint unsigned strobe;
    strobe = system ? hmodel.time_base.strobe_edges[$] : hmodel.ptp.counter.strobe_edges[$];
    chk.note($sformatf("%s: strobe in clock %0d, rise planned in clock %0d, taken in clock %0d",
                       what, strobe, planned, taken));
    chk.check_eq({what, ": strobe in the planned clock"}, strobe, longint'(planned) + delta);
  end
  if (system && delta < 0)
    chk.check(taken > planned, $sformatf(
              "%s: no rise in clock %0d, first rise in clock %0d", what, planned, taken));
  else chk.check_eq({what, ": rise in the planned clock"}, taken, planned);
  ptp_expect_status(delta > 0 ? 5'b11110 : 5'b11010, what);
  ptp_read_pair(what);
  ptp_check_sync0_pair(what, (system && delta == 0) ? value : 64'h0);
  chk.check_eq({what, ": pair taken at the rise"}, hmodel.ptp.capture_clock, taken);

  // Let three rises of the stepped grid pass before the next prediction
  if (system) begin
    ptp_rise_after(taken, rise);
    ptp_rise_after(rise, rise);
    ptp_rise_after(rise, rise);
  end
endtask

task automatic ptp_pair_sync0();
  longint unsigned rise;
  longint unsigned next_rise;
  longint unsigned arm_clock;
  int unsigned     arm_hits;
  int unsigned     now_hits;
  ptp_start();
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR, 4'hF, "IRQ_PAIR enabled");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0001_0000_0000, "PTP load");

  chk.note("SYNC0 arm with SYNC0 inactive, then activated");
  ptp_arm(PAIR_SYNC0, "SYNC0 arm while inactive");
  clk_rst.clocks(3000);
  ptp_expect_status(5'b01001, "armed while SYNC0 is inactive");
  chk.check_eq("no rise while SYNC0 is inactive", ptp_rises.size(), 0);
  ptp_sync_activate("first activation");
  ptp_rise_after(tb_if.cycle, rise);
  ptp_expect_status(5'b11010, "taken at the first rise");
  ptp_read_pair("first SYNC0 pair");
  ptp_check_sync0_pair("first SYNC0 pair");
  chk.check_eq("pair taken in the clock of the first rise", hmodel.ptp.capture_clock, rise);
  ptp_irq_pair_bit("IRQ_PAIR after the SYNC0 pair");
  host_write(REG_IRQ_STATUS, 32'(1) << IRQ_PAIR, 4'hF, "clear IRQ_PAIR");

  chk.note("SYNC0 arms on a running output, each at its next rise");
  for (int n = 0; n < 4; n++) begin
    clk_rst.clocks($urandom_range(10, 1500));
    ptp_arm(PAIR_SYNC0, "SYNC0 arm while running");
    arm_clock = apb.last.done_edge - 1;
    ptp_rise_after(arm_clock, rise);
    ptp_read_pair("running SYNC0 pair");
    ptp_check_sync0_pair("running SYNC0 pair");
    chk.check_eq("pair taken at the next rise", hmodel.ptp.capture_clock, rise);
  end

  chk.note("SYNC0 arm in the clocks around a rise");
  arm_hits = 0;
  for (int delta = -1; delta <= 1; delta++) begin
    ptp_rise_after(tb_if.cycle, rise);
    arm_clock = longint'(ptp_next_rise(rise)) + delta;
    latch_write_at(arm_clock, REG_PAIR_ARM, 32'(PAIR_SYNC0), 4'h1, "SYNC0 arm near a rise");
    ptp_rise_after(rise, next_rise);
    if (next_rise == arm_clock) arm_hits++;
    chk.note($sformatf("SYNC0 arm in clock %0d, rise in clock %0d", arm_clock, next_rise));
    ptp_read_pair($sformatf("SYNC0 arm %0d clocks from the rise", longint'(arm_clock - next_rise)));
    ptp_rise_after(next_rise, rise);
    ptp_read_pair("after the rise that follows");
  end
  chk.check(arm_hits != 0, "a SYNC0 arm fell in the clock of a rise");

  chk.note("NOW arm in the clocks around a rise while a SYNC0 arm waits");
  now_hits = 0;
  for (int delta = -1; delta <= 1; delta++) begin
    ptp_rise_after(tb_if.cycle, rise);
    ptp_arm(PAIR_SYNC0, "SYNC0 arm waiting");
    arm_clock = longint'(ptp_next_rise(rise)) + delta;
    latch_write_at(arm_clock, REG_PAIR_ARM, 32'(PAIR_NOW), 4'h1, "NOW arm near a rise");
    ptp_rise_after(rise, next_rise);
    if (next_rise == arm_clock) now_hits++;
    chk.note($sformatf("NOW arm in clock %0d, rise in clock %0d", arm_clock, next_rise));
    ptp_read_pair($sformatf("NOW arm %0d clocks from the rise", longint'(arm_clock - next_rise)));
  end
  chk.check(now_hits != 0, "a NOW arm fell in the clock of a rise");

  chk.note("SYNC0 pairs around PTP loads and steps, then around system steps");
  for (int delta = -1; delta <= 1; delta++) begin
    ptp_sync0_near_strobe(REG_PTP_LOAD_LO, 64'h0000_0200_0000_0000 + 64'(delta), delta, "PTP load");
    ptp_sync0_near_strobe(REG_PTP_STEP_LO, {32'h0000_0001, $urandom}, delta, "PTP step");
  end
  for (int delta = 1; delta >= -1; delta--)
    ptp_sync0_near_strobe(REG_STEP_LO, -64'd1000, delta, "system step");

  chk.note("deactivation while armed, then a new activation");
  ptp_arm(PAIR_SYNC0, "SYNC0 arm");
  ptp_rise_after(tb_if.cycle, rise);
  clk_rst.clocks(20);
  ptp_arm(PAIR_SYNC0, "SYNC0 arm before the deactivation");
  ptp_sync_stop("deactivation while armed");
  arm_clock = tb_if.cycle;
  clk_rst.clocks(2 * PTP_SYNC_CLOCKS);
  ptp_expect_status(5'b11001, "still armed after the deactivation");
  ptp_sync_activate("second activation");
  ptp_rise_after(arm_clock, rise);
  ptp_expect_status(5'b11010, "taken after the second activation");
  ptp_read_pair("pair after the second activation");
  ptp_check_sync0_pair("pair after the second activation");
  chk.check_eq("pair taken at the first rise after the activation", hmodel.ptp.capture_clock, rise);

  chk.note("SYNC0 arm while SYNC0 is stopped, then a new activation");
  ptp_sync_stop("deactivation");
  arm_clock = tb_if.cycle;
  clk_rst.clocks(PTP_SYNC_CLOCKS);
  ptp_arm(PAIR_SYNC0, "SYNC0 arm while stopped");
  clk_rst.clocks(2 * PTP_SYNC_CLOCKS);
  ptp_expect_status(5'b11001, "armed while SYNC0 is stopped");
  foreach (ptp_rises[i])
    chk.check(ptp_rises[i] <= arm_clock, $sformatf("no rise while stopped, seen in clock %0d",
                                                   ptp_rises[i]));
  ptp_sync_activate("third activation");
  ptp_rise_after(arm_clock, rise);
  ptp_expect_status(5'b11010, "taken after the third activation");
  ptp_read_pair("pair after the third activation");
  ptp_check_sync0_pair("pair after the third activation");
  chk.check_eq("pair taken at the first rise after the third activation",
               hmodel.ptp.capture_clock, rise);

  chk.note("SYNC0 arm while SYNC0 is stopped by a late target, then a new activation");
  host_write64(REG_STEP_LO, 64'd10_000, "step past the next SYNC0 target");
  arm_clock = tb_if.cycle;
  ptp_arm(PAIR_SYNC0, "SYNC0 arm after the late target");
  clk_rst.clocks(3 * PTP_SYNC_CLOCKS);
  ptp_expect_status(5'b11001, "armed while SYNC0 is stopped by a late target");
  foreach (ptp_rises[i])
    chk.check(ptp_rises[i] <= arm_clock, $sformatf("no rise after a late target, seen in clock %0d",
                                                   ptp_rises[i]));
  ptp_sync_activate("activation after the late target");
  ptp_rise_after(arm_clock, rise);
  ptp_expect_status(5'b11010, "taken after the activation");
  ptp_read_pair("pair after the late target");
  ptp_check_sync0_pair("pair after the late target");
  chk.check_eq("pair taken at the first rise after the activation that follows the late target",
               hmodel.ptp.capture_clock, rise);
  ptp_sync_stop("end");
  ptp_finish();
endtask

// Pairs in the clock of a step and the clock before, and STALE from every
// kind of step
typedef enum {
  PTP_KIND_LOAD,
  PTP_KIND_STEP,
  PTP_KIND_OFFSET,
  PTP_KIND_PTP_LOAD,
  PTP_KIND_PTP_STEP
} ptp_step_kind_e;

function automatic logic [11:0] ptp_request_reg(ptp_step_kind_e kind);
  case (kind)
    PTP_KIND_LOAD: return REG_LOAD_LO;
    PTP_KIND_STEP: return REG_STEP_LO;
    PTP_KIND_OFFSET: return REG_OFFSET_LO;
    PTP_KIND_PTP_LOAD: return REG_PTP_LOAD_LO;
    default: return REG_PTP_STEP_LO;
  endcase
endfunction

// Value of a request; an OFFSET write steps by the change of OFFSET
function automatic logic [63:0] ptp_request_value(ptp_step_kind_e kind);
  logic [63:0] value;
  value = {32'h0000_0001, $urandom};
  if (kind == PTP_KIND_OFFSET) value += hmodel.offset;
  return value;
endfunction

// Request of one kind whose high word is on the path in clock x
task automatic ptp_request_at(ptp_step_kind_e kind, longint unsigned x);
  ptp_write64_at(x, ptp_request_reg(kind), ptp_request_value(kind), kind.name());
endtask

task automatic ptp_pair_steps();
  longint unsigned c;
  longint unsigned frame_end;
  ptp_step_kind_e  step_kind;
  ptp_start();
  host_write(REG_IRQ_ENABLE, (32'(1) << IRQ_PAIR) | (32'(1) << IRQ_STEP), 4'hF, "IRQs enabled");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0100_0000_0000, "PTP load");
  for (int kind = PTP_KIND_LOAD; kind <= PTP_KIND_PTP_STEP; kind++) begin
    step_kind = ptp_step_kind_e'(kind);

    // A host arm is at least three clocks behind the request, so datagram
    // arms at F + 8 take the clock before the strobe
    for (int delta = -1; delta <= 1; delta++) begin
      logic [63:0] value;
      logic [11:0] addr;
      chk.note($sformatf("datagram NOW arm %0d clocks from the strobe of a %s", delta,
                         step_kind.name()));
      ptp_set_owner(1'b0);
      ptp_arm(PAIR_NOW, "earlier pair");
      ptp_set_owner(1'b1);
      addr  = ptp_request_reg(step_kind);
      value = ptp_request_value(step_kind);
      host_write(addr, value[31:0], 4'hF, "low word");
      ptp_open_frame();
      host_dg_write(REG_PAIR_ARM, 8'(PAIR_NOW));
      ptp_frame_end(1'b1, frame_end);
      latch_write_at(longint'(frame_end) + 5 - delta, addr + 12'h4, value[63:32], 4'hF, "high word");
      clk_rst.clocks(8);
      ptp_read_pair("pair near a strobe");
      ptp_expect_status(delta < 0 ? 5'b00110 : 5'b00010, "STALE only for the clock before");
      host_read_only(REG_IRQ_STATUS, "IRQ_STATUS");
      host_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, "clear IRQ_STATUS");
    end
    ptp_set_owner(1'b0);
    for (int delta = 0; delta <= 1; delta++) begin
      chk.note($sformatf("host NOW arm %0d clocks from the strobe of a %s", delta,
                         step_kind.name()));
      ptp_arm(PAIR_NOW, "earlier pair");
      clk_rst.drive_point();
      c = tb_if.cycle + 8;
      ptp_request_at(step_kind, c);
      latch_write_at(longint'(c) + 3 + delta, REG_PAIR_ARM, 32'(PAIR_NOW), 4'h1, "NOW arm near the strobe");
      ptp_read_pair("pair near a strobe");
      ptp_expect_status(5'b00010, "not STALE");
    end

    chk.note($sformatf("STALE set by a %s after the capture, cleared by arms",
                       step_kind.name()));
    ptp_arm(PAIR_NOW, "pair");
    clk_rst.clocks(20);
    ptp_expect_status(5'b00010, "valid pair");
    clk_rst.drive_point();
    ptp_request_at(step_kind, tb_if.cycle + 6);
    clk_rst.clocks(4);
    ptp_expect_status(5'b00110, "STALE after the step");
    ptp_read_pair("stale pair keeps its values");
    ptp_arm(PAIR_SYNC0, "SYNC0 arm clears STALE");
    ptp_expect_status(5'b01001, "armed, STALE clear");
    clk_rst.drive_point();
    ptp_request_at(step_kind, tb_if.cycle + 6);
    clk_rst.clocks(4);
    ptp_expect_status(5'b01001, "a step while armed sets no STALE");
    ptp_arm(PAIR_NOW, "NOW arm");
    ptp_expect_status(5'b00010, "new pair");
    clk_rst.drive_point();
    ptp_request_at(step_kind, tb_if.cycle + 6);
    clk_rst.clocks(4);
    ptp_expect_status(5'b00110, "STALE after the next step");
    ptp_arm(PAIR_NOW, "NOW arm clears STALE");
    ptp_expect_status(5'b00010, "new pair, STALE clear");
    ptp_read_pair("pair after the STALE one");
  end

  chk.note("zero steps and trim writes set no STALE");
  host_write64(REG_STEP_LO, 64'h0, "zero STEP");
  host_write64(REG_PTP_STEP_LO, 64'h0, "zero PTP_STEP");
  host_write64(REG_OFFSET_LO, hmodel.offset, "OFFSET unchanged");
  host_write(REG_PTP_TRIM, 32'h0000_4000, 4'hF, "PTP_TRIM");
  clk_rst.clocks(6);
  ptp_expect_status(5'b00010, "no STALE after zero steps");
  ptp_finish();
endtask

// The pair of a frame that wrote OFFSET and armed NOW holds the frame's own
// offset step, whose strobe falls after the frame end and no later than the
// capture
task automatic ptp_check_own_step(longint unsigned frame_end, string what);
  longint unsigned strobe;
  ptp_read_pair(what);
  if (!ptp_build()) return;
  strobe = hmodel.time_base.strobe_edges[$];
  chk.check(strobe > frame_end && strobe <= hmodel.ptp.capture_clock, $sformatf(
            "%s: offset step strobe in clock %0d, frame end at edge %0d, pair of clock %0d",
            what, strobe, frame_end, hmodel.ptp.capture_clock));
  chk.check_eq({what, ": pair taken at F + 8"}, hmodel.ptp.capture_clock, frame_end + 8);
endtask

// STALE from the offset step of a datagram commit, without and with an arm
// of the same frame
task automatic ptp_stale_dg();
  longint unsigned frame_end;
  ptp_start();
  host_write(REG_IRQ_ENABLE, (32'(1) << IRQ_PAIR) | (32'(1) << IRQ_STEP), 4'hF, "IRQs enabled");
  for (int n = 0; n < 3; n++) begin
    chk.note("STALE from a datagram offset step");
    ptp_set_owner(1'b0);
    ptp_arm(PAIR_NOW, "pair");
    ptp_open_frame();
    for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), 8'(b + 1 + 16 * n));
    ptp_frame_end(1'b1, frame_end);
    clk_rst.clocks(12);
    host_wait_known();
    ptp_expect_status(5'b00110, "STALE after the datagram offset step");
    ptp_read_pair("pair after the datagram offset step");
    host_read_time("system time after the datagram offset step");

    chk.note("a datagram offset step while a SYNC0 arm waits sets no STALE");
    ptp_arm(PAIR_SYNC0, "SYNC0 arm");
    ptp_open_frame();
    for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), 8'(b + 2 + 16 * n));
    ptp_frame_end(1'b1, frame_end);
    clk_rst.clocks(12);
    host_wait_known();
    ptp_expect_status(5'b01001, "armed after the datagram offset step");

    chk.note("a frame's own NOW arm after its offset step, then the next frame's step");
    ptp_set_owner(1'b1);
    ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end, hmodel.offset + 64'h100, 1'b1);
    clk_rst.clocks(12);
    host_wait_known();
    ptp_expect_status(5'b00010, "own step, not STALE");
    ptp_check_own_step(frame_end, "NOW pair of the OFFSET frame");
    ptp_open_frame();
    for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), 8'(b + 3 + 16 * n));
    ptp_frame_end(1'b1, frame_end);
    clk_rst.clocks(12);
    host_wait_known();
    ptp_expect_status(5'b00110, "STALE after the next frame's offset step");
  end
  host_read_only(REG_IRQ_STATUS, "IRQ_STATUS");
  ptp_finish();
endtask

// PAIR_DG, datagram arms in good, bad and aborted frames, and arms of both
// sides in one clock
task automatic ptp_owner_test();
  longint unsigned frame_end;
  ptp_start();
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR, 4'hF, "IRQ_PAIR enabled");
  host_read_only(REG_PTP_CTRL, "PTP_CTRL after reset");

  chk.note("host owner: a datagram arm is ignored and counted");
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_expect_status(5'b00000, "no pair from a datagram arm");
  host_read_only(REG_DG_IGNORED, "DG_IGNORED counts the byte");
  host_read_only(REG_DG_STATUS, "DG_STATUS IGNORED");
  ptp_arm(PAIR_NOW, "host arm");
  ptp_expect_status(5'b00010, "host pair");

  chk.note("datagram owner: host arms are ignored");
  ptp_set_owner(1'b1);
  host_read_only(REG_PTP_CTRL, "PTP_CTRL PAIR_DG");
  ptp_expect_status(5'b00010, "the owner change keeps the pair");
  ptp_arm(PAIR_SYNC0, "host arm ignored");
  ptp_expect_status(5'b00010, "host arm ignored");
  host_write(REG_DG_IGNORED, 32'h0, 4'hF, "clear DG_IGNORED");
  host_write(REG_DG_STATUS, 32'hFF, 4'hF, "clear DG_STATUS");

  chk.note("datagram arm in a good frame acts at F + 8");
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_expect_status(5'b00010, "datagram pair");
  ptp_read_pair("datagram pair");
  if (ptp_build()) chk.check_eq("datagram pair taken at F + 8", hmodel.ptp.capture_clock, frame_end + 8);
  host_read_only(REG_DG_IGNORED, "no ignored byte");
  ptp_dg_arm_frame(PAIR_SYNC0, 1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_expect_status(5'b01001, "datagram SYNC0 arm");

  chk.note("datagram arm in a bad frame and in an aborted frame");
  ptp_dg_arm_frame(PAIR_NOW, 1'b0, frame_end);
  clk_rst.clocks(12);
  ptp_expect_status(5'b01001, "bad frame discards the arm");
  ptp_open_frame();
  host_dg_write(REG_PAIR_ARM, 8'h00);
  ptp_open_frame();
  ptp_frame_end(1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_expect_status(5'b01001, "aborted frame discards the arm");
  host_read_only(REG_DG_STATUS, "DG_STATUS BAD and ABORT");

  chk.note("a later arm byte of the same frame replaces the mode");
  ptp_open_frame();
  host_dg_write(REG_PAIR_ARM, 8'h01);
  host_dg_write(REG_PAIR_ARM, 8'hFE);
  ptp_frame_end(1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_expect_status(5'b00010, "NOW from the later byte");

  chk.note("host and datagram arms in one clock under each owner");
  for (int owner = 1; owner >= 0; owner--) begin
    for (int delta = -1; delta <= 1; delta++) begin
      ptp_set_owner(1'b1);
      ptp_open_frame();
      host_dg_write(REG_PAIR_ARM, 8'(PAIR_NOW));
      ptp_set_owner(owner[0]);
      ptp_frame_end(1'b1, frame_end);
      latch_write_at(longint'(frame_end) + 8 + delta, REG_PAIR_ARM, 32'(PAIR_SYNC0), 4'h1,
                     $sformatf("host SYNC0 arm at F + 8 %0d", delta));
      clk_rst.clocks(4);
      ptp_read_pair($sformatf("owner %0d, host arm at F + 8 %0d", owner, delta));
      ptp_expect_status(owner ? 5'b00010 : 5'b01001,
                        $sformatf("owner %0d takes the arm of its side", owner));
    end
  end
  host_read_only(REG_DG_IGNORED, "a committed arm dropped at F + 8 counts nothing");

  chk.note("PAIR_DG cleared between the commit and F + 8");
  ptp_set_owner(1'b1);
  ptp_arm(PAIR_NOW, "host arm ignored");
  ptp_dg_arm_frame(PAIR_SYNC0, 1'b1, frame_end);
  latch_write_at(frame_end + 6, REG_PTP_CTRL, 32'h0, 4'h2, "PAIR_DG cleared at F + 6");
  clk_rst.clocks(6);
  ptp_read_pair("arm dropped at F + 8");
  host_read_only(REG_DG_IGNORED, "DG_IGNORED");

  chk.note("an owner change while armed, then an arm of the new owner");
  ptp_set_owner(1'b0);
  ptp_arm(PAIR_SYNC0, "host SYNC0 arm");
  ptp_set_owner(1'b1);
  ptp_expect_status(5'b01001, "the owner change keeps ARMED");
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_expect_status(5'b00010, "the datagram NOW arm replaces the host arm");
  ptp_dg_arm_frame(PAIR_SYNC0, 1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_set_owner(1'b0);
  ptp_expect_status(5'b01001, "the owner change keeps the datagram arm");
  ptp_arm(PAIR_NOW, "host NOW arm");
  ptp_expect_status(5'b00010, "the host NOW arm replaces the datagram arm");
  ptp_read_pair("pair after the owner changes");

  chk.note("an arm of the side that does not own the pair while the owner reads");
  ptp_set_owner(1'b0);
  ptp_arm(PAIR_NOW, "host pair");
  host_read_only(REG_PAIR_STATUS, "owner reads PAIR_STATUS");
  host_read_only(REG_PAIR_SYS_LO, "owner reads PAIR_SYS_LO");
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end);
  clk_rst.clocks(12);
  host_read_only(REG_PAIR_SYS_HI, "owner reads PAIR_SYS_HI of the same pair");
  host_read_only(REG_PAIR_PTP_LO, "PAIR_PTP_LO");
  host_read_only(REG_PAIR_PTP_HI, "PAIR_PTP_HI");
  ptp_set_owner(1'b1);
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end);
  clk_rst.clocks(12);
  ptp_open_frame();
  ptp_dg_read_range(REG_PAIR_STATUS, 12, "owner reads the first half");
  ptp_arm(PAIR_NOW, "host arm while the owner reads");
  ptp_dg_read_range(REG_PAIR_PTP_LO, 16, "owner reads the second half");
  ptp_good_end();
  ptp_read_pair("pair after the reads");

  chk.note("a frame that writes OFFSET and arms NOW");
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end, 64'h0000_0000_0012_3457 + hmodel.offset, 1'b1);
  clk_rst.clocks(12);
  ptp_expect_status(5'b00010, "pair with its own step, not STALE");
  ptp_check_own_step(frame_end, "pair of the OFFSET frame");
  host_read_time("system time after the frame");
  ptp_open_frame();
  host_dg_write(REG_DELAY, 8'h10);
  for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), 8'(17 * b + 3));
  host_dg_write(REG_PAIR_ARM, 8'h00);
  host_dg_end_with_byte(REG_FWD1, 1'b1, 1'b0, 8'h00);
  ptp_last_end = tb_if.cycle;
  frame_end = tb_if.cycle;
  clk_rst.clocks(20);
  host_wait_known();
  ptp_expect_status(5'b00010, "DELAY, OFFSET and a byte in the end clock: not STALE");
  ptp_check_own_step(frame_end, "pair of the late OFFSET commit");
  host_read_only(REG_IRQ_STATUS, "IRQ_STATUS");
  ptp_finish();
endtask

// LATCH inputs in each domain, steps between an edge and its conversion, and
// domain writes around a waiting edge
task automatic ptp_latch_slot(int s, string what);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] frac;
  host_read(LATCH_SLOT_LO[s], low, $sformatf("%s slot %0d low", what, s));
  host_read(LATCH_SLOT_LO[s] + 12'h4, high, $sformatf("%s slot %0d high", what, s));
  host_read(REG_LATCH_FRAC, frac, $sformatf("%s LATCH_FRAC", what));
  latch_slot_reads++;
endtask

task automatic ptp_latch_all(string what);
  host_read_only(REG_LATCH_STATUS, {what, " LATCH_STATUS"});
  for (int s = 0; s < NUM_LATCH_SLOTS; s++) ptp_latch_slot(s, what);
endtask

// Pin time on the PTP scale while both counters run at the nominal rate
task automatic ptp_latch_pin_check(int s, string what);
  longint unsigned k;
  logic [95:0] pin;
  logic [95:0] pin_ptp;
  ts_t expected;
  longint error;
  longint limit;
  k = hmodel.latch.stamp_edge[s];
  if (!hmodel.latch.domain[s] || !latch_pins.pin_times[s/2].exists(k)) return;
  pin = latch_pins.pin_times[s/2][k];
  pin_ptp = pin - hmodel.time_base.at(k) + hmodel.ptp.counter.at(k);
  expected = {pin_ptp[95:32], pin_ptp[31:24]};
  error = longint'($signed(hmodel.latch.stamp[s] - expected));
  limit = FINE_EN ? HALF_STEP_TS + 1 : TICK_TS / 2 + 16;
  latch_pin_checked++;
  chk.check(error >= -limit && error <= limit,
            $sformatf("%s slot %0d: PTP timestamp is %0d/256 ns from its pin edge", what, s, error));
endtask

// STEPPED and DOMAIN of the rising slots against the specification: input 0
// rose in clock e, input 1 no earlier, and each landed at least three clocks
// after the strobe clocks that count
task automatic ptp_latch_rise_status(longint unsigned e, bit stepped0, bit stepped1,
                                     logic [1:0] domains, string what);
  logic [31:0] data;
  host_read(REG_LATCH_STATUS, data, {what, " LATCH_STATUS"});
  if (!ptp_build()) return;
  chk.check_eq({what, ": edge clock of slot 0"}, hmodel.latch.stamp_edge[0], e);
  chk.check_eq({what, ": STEPPED of slot 0"}, data[12], stepped0);
  chk.check_eq({what, ": DOMAIN of slot 0"}, data[16], domains[0]);
  if (NUM_LATCH < 2) return;
  chk.check_eq({what, ": STEPPED of slot 2"}, data[14], stepped1);
  chk.check_eq({what, ": DOMAIN of slot 2"}, data[18], domains[1]);
endtask

task automatic ptp_latch();
  logic [95:0] t;
  longint unsigned e;
  ptp_watch_on = 1'b0;
  ptp_monitor_start();
  latch_begin();
  ptp_watch_on = 1'b1;
  host_write64(REG_PTP_LOAD_LO, 64'h0000_3000_0000_0000, "PTP load");
  clk_rst.clocks(4);

  chk.note("each input in each domain");
  for (int domains = 0; domains < 4; domains++) begin
    host_write(REG_PTP_CTRL, 32'(domains), 4'h1, "LATCH domain bits");
    host_read_only(REG_PTP_CTRL, "PTP_CTRL");
    latch_arm(2'b11);
    t = latch_ahead(60 + $urandom_range(30));
    latch_pulse(0, t, 25 + $urandom_range(30));
    latch_pulse(1, t + {64'($urandom_range(20)), $urandom}, 25 + $urandom_range(30));
    latch_wait_idle();
    ptp_latch_all($sformatf("domains %02b", domains));
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) ptp_latch_pin_check(s, "domain");
    latch_clear();
  end

  chk.note("continuous mode on input 0 in the PTP domain, input 1 in system time");
  host_write(REG_PTP_CTRL, 32'h1, 4'h1, "input 0 PTP");
  latch_arm(2'b00, 2'b11);
  for (int n = 0; n < 6; n++) begin
    t = latch_ahead(80);
    latch_pulse(0, t, 30);
    latch_pulse(1, t + {64'd5, 32'h0}, 30);
    latch_wait_idle();
    ptp_latch_all("continuous");
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) ptp_latch_pin_check(s, "continuous");
  end
  latch_arm(2'b00, 2'b00);
  latch_clear();

  chk.note("a PTP step and a system step between an edge and its conversion");
  host_write(REG_PTP_CTRL, 32'h1, 4'h1, "input 0 PTP, input 1 system");
  for (int kind = 0; kind < 2; kind++) begin
    for (int delta = -1; delta <= 3; delta++) begin
      latch_arm(2'b11);
      t = latch_ahead(100);
      e = latch_pins.pin_change(0, 1'b1, t);
      void'(latch_pins.pin_change(1, 1'b1, t));
      void'(latch_pins.pin_change(0, 1'b0, t + {64'd150, 32'h0}));
      void'(latch_pins.pin_change(1, 1'b0, t + {64'd150, 32'h0}));

      // The strobe falls in clock e + 1 + delta
      if (kind == 0)
        ptp_write64_at(longint'(e) - 2 + delta, REG_PTP_STEP_LO, 64'h0000_0000_0001_0000, "PTP step near an edge");
      else ptp_write64_at(longint'(e) - 2 + delta, REG_STEP_LO, 64'h0000_0000_0001_0000, "system step near an edge");
      latch_wait_idle();
      ptp_latch_all($sformatf("%s step strobe at edge clock + %0d", kind == 0 ? "PTP" : "system",
                              1 + delta));
      ptp_latch_rise_status(e, kind == 0 && delta >= 0, kind == 1 && delta >= 0, 2'b01,
                            $sformatf("%s step strobe at edge clock + %0d",
                                      kind == 0 ? "PTP" : "system", 1 + delta));
      latch_clear();
    end
  end

  chk.note("domain writes around a waiting edge");
  for (int delta = -2; delta <= 2; delta++) begin
    host_write(REG_PTP_CTRL, 32'h3, 4'h1, "both inputs PTP");
    latch_arm(2'b11);
    t = latch_ahead(100);
    e = latch_pins.pin_change(0, 1'b1, t);
    void'(latch_pins.pin_change(1, 1'b1, t + {64'd40, 32'h0}));
    void'(latch_pins.pin_change(0, 1'b0, t + {64'd150, 32'h0}));
    void'(latch_pins.pin_change(1, 1'b0, t + {64'd160, 32'h0}));
    latch_write_at(longint'(e) + delta, REG_PTP_CTRL, 32'h0, 4'h1, "domain write near the edge");
    latch_wait_idle();
    ptp_latch_all($sformatf("domain write at edge clock %0d", delta));
    ptp_latch_rise_status(e, 1'b0, 1'b0, {1'b0, delta >= 0},
                          $sformatf("domain write at edge clock %0d", delta));
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) ptp_latch_pin_check(s, "domain write");
    latch_clear();
  end
  ptp_unwatch();
  latch_finish();
endtask

// Datagram reads of the PTP block and its ignored writes
task automatic ptp_dg_access();
  logic [11:0] addrs[$];
  ptp_start();
  host_write(REG_PTP_TRIM, 32'hFFF0_1234, 4'hF, "PTP_TRIM");
  host_write(REG_PTP_CTRL, 32'h0000_0103, 4'h3, "PTP_CTRL");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_00AB_FFFF_FF00, "PTP load");
  ptp_arm(PAIR_NOW, "pair");

  chk.note("datagram reads of every PTP group, each byte in order");
  ptp_open_frame();
  ptp_dg_read_range(12'h400, 96, "PTP block");
  ptp_good_end();

  chk.note("partly mapped groups, the unmapped word first and last");
  ptp_open_frame();
  addrs = '{12'h414, 12'h415, 12'h410, 12'h411, 12'h412, 12'h413};
  ptp_dg_read(addrs, "PTP_TIME_FRAC group, unmapped word first");
  ptp_good_end();
  ptp_open_frame();
  addrs = '{12'h458, 12'h459, 12'h45C, 12'h45F, 12'h45A};
  ptp_dg_read(addrs, "PAIR_FRAC group, unmapped word last");
  addrs = '{12'h408, 12'h40F, 12'h40C};
  ptp_dg_read(addrs, "PTP_TIME in one group read");
  ptp_good_end();

  chk.note("datagram writes of every PTP byte are ignored and counted, but the arm");
  for (int owner = 0; owner < 2; owner++) begin
    ptp_set_owner(owner[0]);
    host_write(REG_DG_IGNORED, 32'h0, 4'hF, "clear DG_IGNORED");
    host_write(REG_DG_STATUS, 32'hFF, 4'hF, "clear DG_STATUS");
    ptp_open_frame();
    for (int b = 0; b < 96; b++) if (12'h400 + 12'(b) != REG_PAIR_ARM) host_dg_write(12'h400 + 12'(b), 8'hA5);
    host_dg_write(REG_PAIR_ARM, 8'h01);
    ptp_good_end();
    clk_rst.clocks(12);
    host_read_only(REG_DG_IGNORED, $sformatf("DG_IGNORED with PAIR_DG %0d", owner));
    host_read_only(REG_DG_STATUS, "DG_STATUS");
    host_read_only(REG_PTP_CTRL, "PTP_CTRL unchanged");
    host_read_only(REG_PTP_TRIM, "PTP_TRIM unchanged");
    ptp_read_time("PTP time unchanged by datagram writes");
    ptp_read_pair("pair");
  end
  host_read_only(REG_IRQ_STATUS, "IRQ_STATUS");
  ptp_finish();
endtask

// The PTP block with and without PTP_EN: reads, ignored writes, IRQ bit 17,
// byte 0x444 and the LATCH domain
task automatic ptp_build_check();
  logic [31:0] data;
  longint unsigned frame_end;
  ptp_start();

  // Read twice, because the fraction of PTP time is zero in every eighth clock
  repeat (2) begin
    host_read(REG_PTP_TIME_FRAC, data, "PTP_TIME_FRAC before the first PTP_TIME_LO read");
    chk.check_eq("PTP_TIME_FRAC before the first PTP_TIME_LO read", data, 32'h0);
  end
  host_read_only(REG_ID, "ID");
  host_read(REG_ID, data, "ID");
  chk.check_eq("ID bit 14 is PTP_EN", data[14], ptp_build());
  chk.note("every PTP word after reset, then after writes of ones");
  foreach (PTP_WORDS[i]) host_read_only(PTP_WORDS[i], "after reset");
  for (logic [11:0] word = 12'h400; word < 12'h460; word += 12'h4)
    if (word != REG_PAIR_ARM) host_write(word, 32'hFFFF_FFFF, 4'hF, "ones");
  for (logic [11:0] word = 12'h400; word < 12'h460; word += 12'h4) host_read_only(word, "after ones");
  clk_rst.clocks(4);
  ptp_read_time("PTP time");
  host_read_only(REG_PTP_TRIM, "PTP_TRIM");
  host_write(REG_PTP_CTRL, 32'h0, 4'hF, "PTP_CTRL clear");

  chk.note("IRQ bit 17");
  host_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, "enable all");
  host_read(REG_IRQ_ENABLE, data, "IRQ_ENABLE");
  chk.check_eq("IRQ_ENABLE bit 17 is built with PTP_EN", data[IRQ_PAIR], ptp_build());
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR, 4'hF, "IRQ_PAIR alone");
  ptp_arm(PAIR_NOW, "NOW arm");
  clk_rst.clocks(4);
  host_read(REG_IRQ_STATUS, data, "IRQ_STATUS");
  chk.check_eq("IRQ_STATUS bit 17 after a NOW arm", data[IRQ_PAIR], ptp_build());
  chk.check_eq("o_irq after a NOW arm", tb_if.irq, ptp_build());
  ptp_read_pair("pair");
  host_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, "clear");

  chk.note("byte 0x444 with PAIR_DG written");
  ptp_set_owner(1'b1);
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end);
  clk_rst.clocks(12);
  host_read(REG_DG_IGNORED, data, "DG_IGNORED");
  chk.check_eq("byte 0x444 counted only without PTP_EN", data, 32'(!ptp_build()));
  ptp_read_pair("pair after the datagram arm");

  chk.note("LATCH inputs with the domain bits written");
  if (NUM_LATCH != 0) begin
    logic [95:0] t;
    ptp_watch_on = 1'b0;
    if (latch_pins == null) latch_pins = new(tb_if, hmodel.time_base);
    latch_pins.time_base = hmodel.time_base;
    latch_pins.clear();
    latch_env_on = 1'b1;
    ptp_watch_on = 1'b1;
    host_write(REG_PTP_CTRL, 32'h3, 4'h1, "both inputs PTP");
    host_write64(REG_PTP_LOAD_LO, 64'h0000_7000_0000_0000, "PTP load");
    latch_arm(2'b11);
    t = latch_ahead(60);
    latch_pulse(0, t, 30);
    latch_pulse(1, t + {64'd9, 32'h0}, 30);
    latch_wait_idle();
    ptp_latch_all("domain bits written");
    host_read(REG_LATCH_STATUS, data, "LATCH_STATUS");
    chk.check_eq("DOMAIN bits", data[19:16],
                 ptp_build() ? ((NUM_LATCH == 2) ? 4'hF : 4'h3) : 4'h0);
    latch_env_on = 1'b0;
  end
  host_read_only(REG_IRQ_STATUS, "IRQ_STATUS");
  ptp_finish();
endtask

// Reset with a datagram arm on its way and a staged low word, and an access
// in the first clock after reset
task automatic ptp_reset();
  longint unsigned frame_end;
  ptp_start();
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0055_0000_0000, "PTP load");
  host_write(REG_PTP_TRIM, 32'h0003_0000, 4'hF, "PTP_TRIM");
  host_write(REG_PTP_CTRL, 32'h0000_0103, 4'h3, "PTP_CTRL");
  ptp_arm(PAIR_NOW, "pair");
  host_write(REG_PTP_STEP_LO, 32'h0000_1234, 4'hF, "PTP_STEP_LO staged");
  host_read_only(REG_PTP_TIME_LO, "snapshot taken");

  // Give the pair back to datagrams before F + 8, so that an arm that
  // outlived the reset would act
  chk.note("reset with a datagram arm between its commit and F + 8");
  ptp_dg_arm_frame(PAIR_NOW, 1'b1, frame_end);
  host_setup_in_reset(1'b0, REG_PTP_TIME_LO, 32'h0, 1, 1, "PTP_TIME_LO in the first clock");
  ptp_set_owner(1'b1);
  chk.check(apb.last.done_edge - 1 < frame_end + 7, "PAIR_DG written back before F + 8");
  host_read_only(REG_PTP_TIME_HI, "PTP_TIME_HI");
  host_read_only(REG_PTP_TIME_FRAC, "PTP_TIME_FRAC");
  clk_rst.clocks(12);
  ptp_expect_status(5'b00000, "no pair after reset");
  ptp_set_owner(1'b0);
  ptp_read_pair("after reset");
  host_read_only(REG_PTP_CTRL, "PTP_CTRL after reset");
  host_read_only(REG_PTP_TRIM, "PTP_TRIM after reset");
  host_write(REG_PTP_STEP_HI, 32'h0000_0001, 4'hF, "PTP_STEP_HI with nothing staged");
  clk_rst.clocks(3);
  ptp_read_time("PTP time after the high word alone");

  chk.note("reset in the clocks after a PTP step request");
  for (int after = 0; after < 4; after++) begin
    host_write64(REG_PTP_STEP_LO, 64'h0000_0001_0000_0000, "PTP step");
    host_setup_in_reset(1'b0, REG_PTP_TIME_LO, 32'h0, 1, after + 1, "PTP_TIME_LO after reset");
    host_read_only(REG_PTP_TIME_HI, "PTP_TIME_HI after reset");
  end
  ptp_finish();
endtask

task automatic run_ptp_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "ptp_rate": ptp_rate();
    "ptp_load_step": ptp_load_step();
    "ptp_access_mix": ptp_access_mix();
    "ptp_pair_now": ptp_pair_now();
    "ptp_pair_sync0": ptp_pair_sync0();
    "ptp_pair_steps": ptp_pair_steps();
    "ptp_stale_dg": ptp_stale_dg();
    "ptp_owner": ptp_owner_test();
    "ptp_latch": ptp_latch();
    "ptp_dg_access": ptp_dg_access();
    "ptp_build": ptp_build_check();
    "ptp_reset": ptp_reset();
    "ptp_owner_switch": ptp_owner_switch();
    "ptp_sync0_steps": ptp_sync0_steps();
    "ptp_arm_spacing": ptp_arm_spacing();
    default: found = 1'b0;
  endcase
endtask

// PAIR_DG written in the clock in which a committed datagram arm acts and in
// the clocks on either side, both ways. A datagram NOW arm meets a waiting
// host SYNC0 arm and a datagram SYNC0 arm meets a held host pair, so the
// status tells an accepted arm from a dropped one.
task automatic ptp_owner_switch();
  longint unsigned frame_end;
  longint unsigned write_clock;
  logic     [31:0] data;
  int unsigned     dropped_before;
  int unsigned     accepted;
  int unsigned     dropped;
  ptp_start();
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR, 4'hF, "IRQ_PAIR enabled");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0020_0000_0000, "PTP load");
  accepted = 0;
  dropped  = 0;
  for (int to_host = 1; to_host >= 0; to_host--) begin
    for (int mode = PAIR_NOW; mode <= PAIR_SYNC0; mode++) begin
      // From host to datagrams the arm was staged under PAIR_DG = 1, so the
      // bit was cleared in between, in the frame or after its end
      for (int clear_late = 0; clear_late <= 1 - to_host; clear_late++) begin
        for (int delta = -1; delta <= 1; delta++) begin
          string what;
          bit    accept;
          what = $sformatf("PAIR_DG %0d to %0d at F + 8 %s%0d, datagram %s arm%s", to_host,
                           1 - to_host, (delta < 0) ? "-" : "+", (delta < 0) ? -delta : delta,
                           (mode == PAIR_SYNC0) ? "SYNC0" : "NOW",
                           clear_late ? ", cleared after the frame end" : "");
          chk.note(what);

          // Leave the state that the datagram arm replaces
          ptp_set_owner(1'b0);
          ptp_arm(1 - mode, "host arm");
          ptp_expect_status((mode == PAIR_SYNC0) ? 5'b00010 : 5'b01001, {what, ": before"});
          host_write(REG_DG_IGNORED, 32'h0, 4'hF, "clear DG_IGNORED");
          host_write(REG_DG_STATUS, 32'hFF, 4'hF, "clear DG_STATUS");
          host_write(REG_IRQ_STATUS, 32'(1) << IRQ_PAIR, 4'hF, "clear IRQ_PAIR");

          // Stage the arm under PAIR_DG = 1 and commit it
          ptp_set_owner(1'b1);
          ptp_open_frame();
          host_dg_write(REG_PAIR_ARM, 8'(mode));
          if (!to_host && !clear_late) ptp_set_owner(1'b0);
          ptp_frame_end(1'b1, frame_end);
          if (!to_host && clear_late)
            latch_write_at(frame_end + 4, REG_PTP_CTRL, 32'h0, 4'h2, "PAIR_DG cleared at F + 4");

          // Write PAIR_DG next to the acting clock
          dropped_before = hmodel.ptp.arms_dropped;
          write_clock = longint'(frame_end) + 8 + delta;
          latch_write_at(write_clock, REG_PTP_CTRL, {23'h0, 1'(1 - to_host), 8'h0}, 4'h2,
                         {what, ": PTP_CTRL"});
          accept = to_host ? (write_clock >= frame_end + 8) : (write_clock <= frame_end + 7);
          if (accept) accepted++;
          else dropped++;
          clk_rst.clocks(4);

          // Outcome by the specification, then every register against the model
          if (accept)
            ptp_expect_status((mode == PAIR_SYNC0) ? 5'b01001 : 5'b00010, {what, ": accepted"});
          else ptp_expect_status((mode == PAIR_SYNC0) ? 5'b00010 : 5'b01001, {what, ": dropped"});
          chk.check_eq({what, ": model drops the arm"}, hmodel.ptp.arms_dropped - dropped_before,
                       !accept);
          if (accept && mode == PAIR_NOW)
            chk.check_eq({what, ": pair taken at F + 8"}, hmodel.ptp.capture_clock, frame_end + 8);
          ptp_read_pair(what);
          host_read(REG_DG_IGNORED, data, {what, ": DG_IGNORED"});
          chk.check_eq({what, ": a dropped committed arm counts nothing"}, data, 32'h0);
          host_read_only(REG_DG_STATUS, {what, ": DG_STATUS"});
          host_read_only(REG_PTP_CTRL, {what, ": PTP_CTRL"});
          ptp_irq_pair_bit(what);
        end
      end
    end
  end
  chk.note($sformatf("%0d committed arms accepted, %0d dropped", accepted, dropped));
  ptp_finish();
endtask

// SYNC0 pairs with a step strobe in the clock before the rise, in the clock of
// the rise and in the clock after it, for a host step, a host OFFSET step and
// a PTP step of either sign. The rise is predicted from the three before it,
// which at trim zero repeat every 6,400 clocks.

// Wait for three rises after clock x and return the last
task automatic ptp_three_rises(longint unsigned x, output longint unsigned last);
  int unsigned count;
  last = 0;
  repeat (8 * PTP_SYNC_CLOCKS) begin
    count = 0;
    foreach (ptp_rises[i]) if (ptp_rises[i] > x) count++;
    if (count >= 3) begin
      last = ptp_rises[$];
      break;
    end
    clk_rst.clocks(1);
  end
  chk.check(last != 0, $sformatf("three o_sync0 rises after clock %0d", x));
endtask

// T(k) less a step, against a SYNC0 target: above it by at most two ticks
task automatic ptp_check_lead(string what, longint unsigned k, logic [63:0] target,
                              logic [63:0] step);
  logic [95:0] sys;
  logic [95:0] lead;
  hmodel.settle(tb_if.cycle);
  sys  = hmodel.time_base.at(k);
  lead = sys - {step, 32'h0} - {target, 32'h0};
  chk.check(lead != 0 && lead <= 2 * PTP_TICK, $sformatf(
            "%s: T(%0d) = %0h less the step %0d ns is %0h after the target %0d ns",
            what,
            k,
            sys,
            longint'(step),
            lead,
            target
            ));
endtask

function automatic bit ptp_rose_in(longint unsigned k);
  foreach (ptp_rises[i]) if (ptp_rises[i] == k) return 1'b1;
  return 1'b0;
endfunction

task automatic ptp_sync0_steps();
  ptp_step_kind_e  kinds[3];
  longint unsigned settled;
  longint unsigned rise;
  longint unsigned k;
  longint unsigned strobe;
  longint unsigned taken;
  logic     [95:0] sys;
  logic     [63:0] target;
  logic     [63:0] step;
  logic     [63:0] value;
  logic     [31:0] data;
  logic     [31:0] sync_status;
  logic            err;
  bit              system;
  kinds = '{PTP_KIND_STEP, PTP_KIND_OFFSET, PTP_KIND_PTP_STEP};
  ptp_start();
  chk.check(ptp_build(), "the build has the PTP domain");
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR, 4'hF, "IRQ_PAIR enabled");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0040_0000_0000, "PTP load");
  ptp_sync_activate("SYNC0 running");
  ptp_arm(PAIR_SYNC0, "first SYNC0 arm");
  ptp_rise_after(tb_if.cycle, taken);
  ptp_expect_status(5'b11010, "first SYNC0 pair");
  settled = tb_if.cycle;

  foreach (kinds[n]) begin
    system = kinds[n] != PTP_KIND_PTP_STEP;
    for (int sign = 1; sign >= -1; sign -= 2) begin
      for (int delta = -1; delta <= 1; delta++) begin
        string what;
        string label;
        what = $sformatf("%s of %s sign, strobe at the rise %s%0d", kinds[n].name(),
                         (sign > 0) ? "positive" : "negative", (delta < 0) ? "-" : "+",
                         (delta < 0) ? -delta : delta);
        chk.note(what);

        // Predict the next rise and its target from the rises since the last step
        ptp_three_rises(settled, rise);
        k = ptp_rises[ptp_rises.size()-3] + PTP_SYNC_3_CLOCKS;
        hmodel.settle(tb_if.cycle);
        sys = hmodel.time_base.at(rise);
        target = ptp_sync_start + ((sys[95:32] - ptp_sync_start) / PTP_SYNC_CYCLE) * PTP_SYNC_CYCLE;
        ptp_check_lead({what, ": rise before"}, rise, target, 64'h0);
        target += PTP_SYNC_CYCLE;

        // Arm, then step with its strobe next to the predicted rise
        ptp_arm(PAIR_SYNC0, {what, ": SYNC0 arm"});
        chk.check(apb.last.done_edge - 1 > rise, {what, ": arm after the rise before"});
        step  = 64'(sign * (1000 + int'($urandom_range(0, 999))));
        value = (kinds[n] == PTP_KIND_OFFSET) ? hmodel.offset + step : step;
        strobe = longint'(k) + delta;
        ptp_write64_at(strobe - 3, ptp_request_reg(kinds[n]), value, {what, ": request"});
        chk.check(system ? hmodel.ptp.sys_strobe(strobe) : hmodel.ptp.ptp_strobe(strobe),
                  {what, ": model strobe in the planned clock"});

        // PAIR_STATUS in the clock after the rise
        latch_read_at(k + 1, REG_PAIR_STATUS, data, {what, ": PAIR_STATUS after the rise"});
        chk.check_eq({what, ": PAIR_STATUS in the clock after the rise"}, data[4:0],
                     (system && delta < 0) ? 5'b11001 : 5'b11010);

        if (system && delta < 0) begin
          // A system step strobe in the clock before the rise drops it
          clk_rst.clocks(4);
          chk.check(!ptp_rose_in(k), {what, ": no rise in the predicted clock"});
          if (!FINE_EN && sign > 0) begin
            // The compare was disarmed and its target is now behind the time
            clk_rst.clocks(2 * PTP_SYNC_CLOCKS);
            apb.read(REG_SYNC_STATUS, sync_status, err);
            chk.check(sync_status[0] === 1'b0 && sync_status[10] === 1'b1, $sformatf(
                      "%s: SYNC0 stopped with LATE0, SYNC_STATUS 0x%08h", what, sync_status));
            ptp_expect_status(5'b11001, {what, ": still armed"});
            ptp_sync_activate({what, ": activation after LATE0"});
            target = ptp_sync_start;
          end else begin
            // Without the fine grid the compare was disarmed and its target
            // is checked again; with it the target counts as taken
            if (FINE_EN) target += PTP_SYNC_CYCLE;
          end
          ptp_rise_after(strobe, taken);
          chk.check_eq({what, ": pair taken at the first rise after the strobe"},
                       hmodel.ptp.capture_clock, taken);
          ptp_check_lead({what, ": pair"}, taken, target, 64'h0);
          ptp_expect_status(5'b11010, {what, ": pair from after the step"});
        end else begin
          ptp_rise_after(k - 1, taken);
          chk.check_eq({what, ": rise in the predicted clock"}, taken, k);
          chk.check_eq({what, ": pair taken at the rise"}, hmodel.ptp.capture_clock, k);
          ptp_check_lead({what, ": pair"}, k, target, (system && delta == 0) ? step : 64'h0);
          // Form the label first: a string built in a ternary argument of a
          // waiting task is freed twice by Verilator 5.052
          label = (delta > 0) ? {what, ": STALE"} : {what, ": not STALE"};
          ptp_expect_status((delta > 0) ? 5'b11110 : 5'b11010, label);
        end
        ptp_read_pair(what);
        ptp_irq_pair_bit(what);
        host_write(REG_IRQ_STATUS, 32'(1) << IRQ_PAIR, 4'hF, "clear IRQ_PAIR");
        settled = tb_if.cycle;
      end
    end
  end
  ptp_sync_stop("end");
  ptp_finish();
endtask

// Pair arms under a broken byte-interface spacing: frame A stages commits and
// ends good at edge F, and frame B opens at F + 1 while they still wait
typedef struct {
  longint unsigned at;
  bit              sof;
  bit              strobe;
  logic     [11:0] addr;
  bit              rd;
  bit              wr;
  logic     [ 7:0] data;
  bit              frame_end;
  bit              ok;
} ptp_spacing_slot_t;

typedef struct {
  logic [11:0] addr;
  bit          rd;
  bit          wr;
  logic [7:0]  data;
} ptp_spacing_byte_t;

int unsigned ptp_spacing_dropped;
int unsigned ptp_spacing_arm_bytes;
int unsigned ptp_spacing_arms_waiting;
logic [63:0] ptp_spacing_offset;

function automatic ptp_spacing_byte_t ptp_spacing_arm_byte(bit mode);
  return '{addr: REG_PAIR_ARM, rd: 1'b0, wr: 1'b1, data: {7'h0, mode}};
endfunction

function automatic ptp_spacing_byte_t ptp_spacing_read_byte(logic [11:0] addr);
  return '{addr: addr, rd: 1'b1, wr: 1'b0, data: 8'h00};
endfunction

function automatic ptp_spacing_byte_t ptp_spacing_write_byte(logic [11:0] addr, logic [7:0] data);
  return '{addr: addr, rd: 1'b0, wr: 1'b1, data: data};
endfunction

function automatic void ptp_spacing_put(ref ptp_spacing_slot_t slots[$], input longint unsigned at,
                                        input ptp_spacing_byte_t item);
  ptp_spacing_slot_t slot;
  slot = '{at: at, sof: 1'b0, strobe: 1'b1, addr: item.addr, rd: item.rd, wr: item.wr,
           data: item.data, frame_end: 1'b0, ok: 1'b0};
  slots.push_back(slot);
endfunction

// Drive the slots at their edges, tell the model, and check every read byte
// at its return: the group as the model holds it one clock after its path
// clock, the snapshot, or 0 for a read dropped behind waiting commits
task automatic ptp_spacing_drive(ptp_spacing_slot_t slots[$], string what);
  longint unsigned strobe_at [$];
  logic     [11:0] strobe_addr[$];
  longint unsigned serve_at  [$];
  logic     [63:0] group_at  [longint unsigned];
  logic     [11:3] group_of  [longint unsigned];
  longint unsigned last;
  last = slots[$].at;
  fork
    begin
      longint unsigned snap_path;
      bit              frame_b;
      snap_path = 0;
      frame_b = 1'b0;
      foreach (slots[i]) begin
        longint unsigned n;
        n = slots[i].at;
        clk_rst.before_edge(n);
        if (slots[i].sof) begin
          tb_if.sof_valid = 4'b0001;
          tb_if.sof_phase[0] = 5'($urandom_range(0, 15));
          hmodel.dg_start_of_frame(n);
          ptp_last_sof = n;
          snap_path = 0;
          frame_b = 1'b1;
        end
        if (slots[i].strobe) begin
          tb_if.dg_valid = 1'b1;
          tb_if.dg_read  = slots[i].rd;
          tb_if.dg_write = slots[i].wr;
          tb_if.dg_addr  = slots[i].addr;
          tb_if.dg_wdata = slots[i].data;
          if (slots[i].rd) begin
            longint unsigned path;
            path = hmodel.dg_read_strobe(slots[i].addr, n);
            if (path != 0) begin
              snap_path = path;
              group_of[path] = slots[i].addr[11:3];
            end
            strobe_at.push_back(n);
            strobe_addr.push_back(slots[i].addr);
            serve_at.push_back(hmodel.dg_dropped ? 0 : snap_path);
            chk.check(hmodel.dg_dropped || snap_path != 0, $sformatf(
                      "%s: byte 0x%03h is served by a group read", what, slots[i].addr));
            if (hmodel.dg_dropped) begin
              ptp_spacing_dropped++;
              chk.note($sformatf("%s: read of 0x%03h at edge %0d dropped behind waiting commits",
                                 what, slots[i].addr, n));
            end
          end
          if (slots[i].wr) begin
            hmodel.dg_write_strobe(slots[i].addr, slots[i].data, n);
            if (slots[i].addr == REG_PAIR_ARM) begin
              ptp_spacing_arm_bytes++;
              if (frame_b && hmodel.dg_waiting_commit(n) != 0) ptp_spacing_arms_waiting++;
            end
            if (hmodel.dg_dropped) begin
              ptp_spacing_dropped++;
              chk.note($sformatf("%s: write of 0x%03h at edge %0d dropped behind waiting commits",
                                 what, slots[i].addr, n));
            end else if (frame_b && slots[i].addr[11:3] == REG_OFFSET_LO[11:3]) begin
              ptp_spacing_offset[8*slots[i].addr[2:0]+:8] = slots[i].data;
            end
          end
        end
        if (slots[i].frame_end) begin
          tb_if.dg_frame_end = 1'b1;
          tb_if.dg_frame_ok  = slots[i].ok;
          hmodel.dg_frame_end(slots[i].ok, n);
          ptp_last_end = n;
        end
        clk_rst.clocks(1);
        tb_if.sof_valid    = '0;
        tb_if.dg_valid     = 1'b0;
        tb_if.dg_read      = 1'b0;
        tb_if.dg_write     = 1'b0;
        tb_if.dg_frame_end = 1'b0;
        tb_if.dg_frame_ok  = 1'b0;
      end
    end
    begin
      int unsigned index;
      index = 0;
      while (tb_if.cycle < last + DG_RD_LATENCY + 2) begin
        @(posedge clk);
        if (group_of.exists(tb_if.cycle))
          group_at[tb_if.cycle] = hmodel.peek_group(group_of[tb_if.cycle], tb_if.cycle);
        if (index < strobe_at.size() && tb_if.cycle + 1 == strobe_at[index] + DG_RD_LATENCY) begin
          logic [7:0] expected;
          expected = 8'h00;
          if (serve_at[index] != 0) expected = group_at[serve_at[index]][8*strobe_addr[index][2:0]+:8];
          chk.check(tb_if.dg_rvalid === 1'b1 && tb_if.dg_rdata === expected, $sformatf(
                    "%s: datagram byte 0x%03h at edge %0d (group read in clock %0d): rvalid %b data 0x%02h, expected 0x%02h",
                    what,
                    strobe_addr[index],
                    strobe_at[index],
                    serve_at[index],
                    tb_if.dg_rvalid,
                    tb_if.dg_rdata,
                    expected
                    ));
          ptp_dg_bytes_checked++;
          index++;
        end else begin
          chk.check(tb_if.dg_rvalid === 1'b0, $sformatf(
                    "%s: o_dg_rvalid without a strobe at edge %0d", what, tb_if.cycle + 1));
        end
      end
      chk.check_eq({what, ": datagram bytes returned"}, index, strobe_at.size());
    end
  join
endtask

// Frame A writes DELAY, OFFSET and RING bytes as asked, may arm the pair, and
// ends good at edge F with a read of the DELAY group in the same clock, so
// its commits compete from F + 2. Frame B opens at F + 1, sends its bytes at
// F + 2 on, and ends at F + b_end. A host read of host_addr can be set up at
// F + host_at.
task automatic ptp_spacing_case(string what, bit a_delay, bit a_offset, bit a_ring, int a_arm,
                                ptp_spacing_byte_t b_bytes[$], int b_end, bit b_ok,
                                output longint unsigned frame_end, output longint unsigned b_frame_end,
                                input int host_at = 0, input logic [11:0] host_addr = REG_PAIR_STATUS);
  ptp_spacing_slot_t slots[$];
  ptp_spacing_slot_t slot;
  longint unsigned   at;
  logic       [63:0] offset_value;
  apb_result_t       result;

  chk.note(what);
  ptp_open_frame();
  clk_rst.drive_point();
  at = tb_if.cycle + 2;
  // Step back only, so that SYNC0 never finds its target late
  offset_value = hmodel.offset - 64'($urandom_range(40, 400));
  if (a_delay) begin
    ptp_spacing_put(slots, at, ptp_spacing_write_byte(REG_DELAY, 8'($urandom_range(16, 255))));
    ptp_spacing_put(slots, at + 2, ptp_spacing_write_byte(REG_DELAY + 12'h1, 8'h01));
    at += 4;
  end
  if (a_offset) begin
    for (int b = 0; b < 8; b++)
      ptp_spacing_put(slots, at + longint'(2 * b), ptp_spacing_write_byte(REG_OFFSET_LO + 12'(b), offset_value[8*b+:8]));
    at += 16;
  end
  if (a_ring) begin
    ptp_spacing_put(slots, at, ptp_spacing_write_byte(REG_RING, 8'h00));
    at += 2;
  end
  if (a_arm >= 0) begin
    ptp_spacing_put(slots, at, ptp_spacing_arm_byte(a_arm[0]));
    at += 2;
  end

  // Good end of A with a read access in its clock
  frame_end = at + 4;
  ptp_spacing_put(slots, frame_end, ptp_spacing_read_byte(REG_DELAY));
  slots[$].frame_end = 1'b1;
  slots[$].ok = 1'b1;

  // B opens one clock after the end of A
  slot = '{at: frame_end + 1, sof: 1'b1, strobe: 1'b0, addr: '0, rd: 1'b0, wr: 1'b0, data: '0,
           frame_end: 1'b0, ok: 1'b0};
  slots.push_back(slot);
  // An OFFSET byte of B writes one below the byte of A, so that it steps back
  // where it is kept
  foreach (b_bytes[i]) begin
    ptp_spacing_byte_t item;
    item = b_bytes[i];
    if (item.wr && item.addr[11:3] == REG_OFFSET_LO[11:3]) begin
      item.data = offset_value[8*item.addr[2:0]+:8];
      if (item.data != 0) item.data--;
    end
    ptp_spacing_put(slots, frame_end + 2 + longint'(i), item);
  end
  b_frame_end = frame_end + longint'(b_end);
  chk.check(b_end > 1 + b_bytes.size(), {what, ": B ends after its last byte"});
  slot = '{at: b_frame_end, sof: 1'b0, strobe: 1'b0, addr: '0, rd: 1'b0, wr: 1'b0, data: '0,
           frame_end: 1'b1, ok: b_ok};
  slots.push_back(slot);

  ptp_spacing_offset = offset_value;
  if (host_at != 0) begin
    fork
      ptp_spacing_drive(slots, what);
      begin
        clk_rst.before_edge(longint'(frame_end) + host_at);
        apb.access(1'b0, host_addr, '0, 4'h0, result);
        chk.check_eq({what, ": host setup edge"}, result.setup_edge, longint'(frame_end) + host_at);
        host_check_read(result, {what, ": host read while the commits wait"});
        chk.note($sformatf("%s: host read set up at F + %0d is on the path in clock F + %0d", what,
                           host_at, result.done_edge - 1 - frame_end));
      end
    join
  end else begin
    ptp_spacing_drive(slots, what);
  end

  // Let a committed arm act and the offset steps land
  clk_rst.before_edge(b_frame_end + PAIR_DG_DELAY + 4);
  host_wait_known();
  if (a_offset) begin
    if (!b_ok) ptp_spacing_offset = offset_value;
    chk.check_eq({what, ": model OFFSET holds the bytes of A and the kept bytes of B"}, hmodel.offset,
                 ptp_spacing_offset);
  end
endtask

// STALE for a step that landed while VALID was set, ARMED and VALID kept
function automatic logic [4:0] ptp_spacing_kept(logic [4:0] prior, bit stepped);
  logic [4:0] after;
  after = prior;
  if (stepped && prior[1]) after[2] = 1'b1;
  return after;
endfunction

// PAIR_STATUS of the model two clocks on, settled no further than the o_irq
// comparison has gone
task automatic ptp_spacing_status(output logic [4:0] status);
  clk_rst.clocks(2);
  hmodel.settle(tb_if.cycle);
  status = 5'(hmodel.ptp.status_word());
endtask

task automatic ptp_spacing_status_clear(string what);
  logic [31:0] data;
  host_read(REG_DG_STATUS, data, {what, ": DG_STATUS"});
  chk.check_eq({what, ": DG_STATUS SPACING"}, data[1], 1'b1);
  host_read_only(REG_DG_IGNORED, {what, ": DG_IGNORED"});
  host_write(REG_DG_STATUS, 32'hFF, 4'hF, "clear DG_STATUS");
  host_write(REG_DG_IGNORED, 32'h0, 4'hF, "clear DG_IGNORED");
  host_write(REG_IRQ_STATUS, 32'(1) << IRQ_PAIR, 4'hF, "clear IRQ_PAIR");
endtask

task automatic ptp_arm_spacing();
  longint unsigned   frame_end;
  longint unsigned   b_frame_end;
  longint unsigned   rise;
  ptp_spacing_byte_t b_bytes[$];
  logic       [31:0] data;
  logic       [ 4:0] prior;
  int unsigned       ignored;
  int unsigned       cases;

  ptp_start();

  // Switch off the start-of-frame spacing check, which flags the stimulus.
  // The build defines ODC_SPACING_ERRORS, which leaves out the other input
  // checks and the commit checks that hold only with the spacing kept.
`ifndef ODC_GATE_LEVEL
  $assertoff(0, dut.u_port_latch.a_sof0_spacing);
`endif
  ptp_spacing_dropped = 0;
  ptp_spacing_arm_bytes = 0;
  ptp_spacing_arms_waiting = 0;
  cases = 0;
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR, 4'hF, "IRQ_PAIR enabled");
  host_write64(REG_PTP_LOAD_LO, 64'h0000_0200_0000_0000, "PTP load");
  host_write(REG_PTP_TRIM, 32'h0002_0000, 4'hF, "PTP_TRIM");
  ptp_sync_activate("SYNC0 for the SYNC0 arms");
  ptp_arm(PAIR_NOW, "first host pair");
  ptp_set_owner(1'b1);

  chk.note("an arm byte of frame B staged while the commits of frame A wait");
  for (int order = 0; order < 2; order++) begin
    for (int mode = 0; mode < 2; mode++) begin
      for (int ok = 1; ok >= 0; ok--) begin
        int b_end;
        b_bytes.delete();
        // Order 0: the arm byte first, then a read; order 1: a read that moves
        // the commits, then the arm byte, then a byte of OFFSET
        if (order == 0) begin
          b_bytes.push_back(ptp_spacing_arm_byte(mode[0]));
          b_bytes.push_back(ptp_spacing_read_byte(REG_OFFSET_LO + 12'h2));
        end else begin
          b_bytes.push_back(ptp_spacing_read_byte(REG_OFFSET_LO + 12'h1));
          b_bytes.push_back(ptp_spacing_arm_byte(mode[0]));
          b_bytes.push_back(ptp_spacing_write_byte(REG_OFFSET_LO, 8'h5A));
          b_bytes.push_back(ptp_spacing_read_byte(REG_PAIR_STATUS));
        end
        // End B a few clocks after its bytes for a NOW arm, late for a SYNC0 arm
        b_end = (mode == 0) ? 2 + b_bytes.size() + 1 : 62;
        ptp_spacing_status(prior);
        ptp_spacing_case($sformatf("A writes DELAY, OFFSET%s; B arms %s, order %0d, ends %s at F + %0d",
                                   RING_EN ? " and RING" : "", mode ? "SYNC0" : "NOW", order,
                                   ok ? "good" : "bad", b_end),
                         1'b1, 1'b1, RING_EN, -1, b_bytes, b_end, ok[0], frame_end, b_frame_end);
        cases++;
        if (ptp_build() && ok) begin
          if (mode == 0)
            chk.check_eq("B's NOW pair taken in clock F_B + 8", hmodel.ptp.capture_clock,
                         b_frame_end + 8);
          ptp_expect_status(mode == 0 ? 5'b00010 : 5'b01001, "after the arm of B");
        end else begin
          ptp_expect_status(ptp_spacing_kept(prior, 1'b1), "B's arm discarded");
        end
        ptp_read_pair("pair after B");
        ptp_irq_pair_bit("IRQ_PAIR after B");
        if (ptp_build() && ok && mode == 1) begin
          ptp_rise_after(b_frame_end + 8, rise);
          ptp_expect_status(5'b11010, "B's SYNC0 arm taken at the next rise");
          ptp_read_pair("SYNC0 pair of B");
          ptp_check_sync0_pair("SYNC0 pair of B");
          chk.check_eq("pair of B taken at the first rise after F_B + 8", hmodel.ptp.capture_clock,
                       rise);
        end
        host_read_only(REG_OFFSET_LO, "OFFSET_LO of frame A");
        host_read_only(REG_OFFSET_HI, "OFFSET_HI of frame A");
        host_read_only(REG_DELAY, "DELAY of frame A");
        host_read_time("system time after both frames");
        ptp_spacing_status_clear("B arms while commits wait");
      end
    end
  end

  if (RING_EN) begin
    chk.note("frame A writes DELAY and RING only, so no step lands");
    b_bytes.delete();
    b_bytes.push_back(ptp_spacing_read_byte(REG_PAIR_STATUS));
    b_bytes.push_back(ptp_spacing_arm_byte(PAIR_NOW));
    b_bytes.push_back(ptp_spacing_read_byte(REG_DELAY));
    ptp_spacing_case("A writes DELAY and RING; B reads, arms NOW, reads", 1'b1, 1'b0, 1'b1, -1,
                     b_bytes, 40, 1'b1, frame_end, b_frame_end);
    cases++;
    if (ptp_build()) ptp_expect_status(5'b00010, "NOW pair of B");
    ptp_read_pair("pair after B");
    host_read_only(REG_DELAY, "DELAY of frame A");
    ptp_spacing_status_clear("DELAY and RING");
  end

  chk.note("frame A arms NOW and B's read moves its OFFSET commit to the latest clock");
  for (int variant = 0; variant < 3; variant++) begin
    longint unsigned step_clock;
    b_bytes.delete();
    b_bytes.push_back(ptp_spacing_read_byte(REG_PAIR_STATUS + 12'h1));
    b_bytes.push_back(ptp_spacing_read_byte(REG_OFFSET_LO + 12'h4));
    if (variant == 1) b_bytes.push_back(ptp_spacing_arm_byte(PAIR_SYNC0));
    if (variant == 2) b_bytes.push_back(ptp_spacing_arm_byte(PAIR_NOW));
    ptp_spacing_case($sformatf("A arms NOW with DELAY, OFFSET%s; B reads twice%s, ends %s",
                               RING_EN ? " and RING" : "",
                               variant == 0 ? "" : variant == 1 ? " and arms SYNC0" : " and arms NOW",
                               variant == 0 ? "bad" : "good at F + 5"),
                     1'b1, 1'b1, RING_EN, PAIR_NOW, b_bytes, variant == 0 ? 30 : 5, variant != 0,
                     frame_end, b_frame_end, 2);
    cases++;
    step_clock = 0;
    foreach (hmodel.time_base.strobe_edges[i])
      if (hmodel.time_base.strobe_edges[i] > frame_end) step_clock = hmodel.time_base.strobe_edges[i];
    chk.check_eq("the offset step of A lands in clock F + 8", step_clock, frame_end + 8);
    if (ptp_build()) begin
      if (variant == 0) begin
        chk.check_eq("A's pair taken in clock F + 8", hmodel.ptp.capture_clock, frame_end + 8);
        ptp_expect_status(5'b00010, "A's pair holds its own step, not STALE");
      end else if (variant == 1) begin
        ptp_expect_status(5'b01001, "B's SYNC0 arm after A's NOW pair");
      end else begin
        chk.check_eq("B's pair taken in clock F + 13", hmodel.ptp.capture_clock, frame_end + 13);
        ptp_expect_status(5'b00010, "B's NOW pair after A's");
      end
    end
    ptp_read_pair("pair after A and B");
    ptp_irq_pair_bit("IRQ_PAIR after A and B");
    if (ptp_build() && variant == 1) begin
      ptp_rise_after(frame_end + 13, rise);
      ptp_read_pair("SYNC0 pair of B");
      ptp_check_sync0_pair("SYNC0 pair of B");
    end
    host_read_only(REG_OFFSET_LO, "OFFSET_LO of frame A");
    host_read_time("system time after both frames");
    ptp_spacing_status_clear("A arms");
  end

  chk.note("the host owns the pair: B's arm byte is counted while the commits wait");
  ptp_set_owner(1'b0);
  for (int mode = 0; mode < 2; mode++) begin
    ptp_arm(PAIR_NOW, "host pair");
    b_bytes.delete();
    b_bytes.push_back(ptp_spacing_arm_byte(mode[0]));
    b_bytes.push_back(ptp_spacing_read_byte(REG_OFFSET_LO));
    ptp_spacing_status(prior);
    ptp_spacing_case($sformatf("host owner; B arms %s", mode ? "SYNC0" : "NOW"), 1'b1, 1'b1,
                     RING_EN, -1, b_bytes, 50, 1'b1, frame_end, b_frame_end);
    cases++;
    host_read(REG_DG_IGNORED, data, "DG_IGNORED");
    chk.check_eq("DG_IGNORED counts the arm byte", data, 32'h1);
    ptp_expect_status(ptp_spacing_kept(prior, 1'b1), "no arm from B");
    ptp_read_pair("host pair kept");
    ptp_spacing_status_clear("host owner");
  end

  // Count the arm bytes that a build without PTP_EN ignores
  ignored = ptp_build() ? 0 : ptp_spacing_arm_bytes;
  chk.note($sformatf(
           "%0d cases, %0d arm bytes (%0d of B while commits wait), %0d accesses and bytes dropped, %0d ignored without PTP_EN",
           cases, ptp_spacing_arm_bytes, ptp_spacing_arms_waiting, ptp_spacing_dropped, ignored));
  chk.check(ptp_spacing_arms_waiting >= 8, "arm bytes of B came while commits of A waited");
  chk.check(ptp_spacing_dropped != 0, "a byte of frame B was dropped behind waiting commits");
  ptp_sync_stop("end");
  ptp_finish();
endtask
