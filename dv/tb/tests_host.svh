// Otley-DC host and time-base tests

odc_host_model   hmodel;
bit              host_irq_check_en;
longint unsigned host_irq_checked;
bit              host_no_waits = 1'b1;

localparam logic [11:0] HOST_RO_WORDS[11] = '{
    REG_ID,
    REG_SYSTIME_FRAC,
    REG_TRIM,
    REG_TIME_DIFF,
    REG_DG_STATUS,
    REG_RX_STATUS,
    REG_RX1,
    REG_RX_FRAC,
    REG_LOOP1,
    REG_SYNC0_NEXT_HI,
    REG_LINK
};

// Compare o_irq with the model in every clock out of reset
always @(posedge clk) begin
  logic expected;
  bit   known;
  if (host_irq_check_en && hmodel != null && tb_if.rst_n === 1'b1 && rst_n_prev === 1'b1) begin
    hmodel.irq_output(tb_if.cycle + 1, expected, known);
    if (known) begin
      host_irq_checked++;
      if (tb_if.irq !== expected)
        chk.check(1'b0, $sformatf(
                  "o_irq in clock %0d: seen %b, expected %b", tb_if.cycle + 1, tb_if.irq, expected
                  ));
    end
  end
end

// APB response rules in every clock
always @(posedge clk) begin
  if (chk != null && tb_if.pslverr === 1'b1 && tb_if.pready !== 1'b1)
    chk.check(1'b0, $sformatf("pslverr without pready at edge %0d", tb_if.cycle + 1));
  if (chk != null && tb_if.rst_n === 1'b0 && {tb_if.pready, tb_if.pslverr, tb_if.irq} !== 3'b000)
    chk.check(1'b0, $sformatf(
              "pready, pslverr or irq high in a reset clock at edge %0d", tb_if.cycle + 1));
end

function automatic void host_model_new();
  hmodel = new(NUM_PORTS, SYNC1_EN, NUM_LATCH, FINE_EN, HOLDOVER_EN, LOOP_DIFF_EN, GBE_EN,
               RING_EN, FWD_DEFAULT, RFWD_DEFAULT, ptp_build());
endfunction

// Reset the block and the model; returns at the drive point of the first
// clock after reset
task automatic host_start(int unsigned cycles = 8);
  if (hmodel == null) host_model_new();
  host_irq_check_en = 1'b0;
  clk_rst.reset(cycles);
  hmodel.reset(tb_if.cycle + 1);
  host_irq_check_en = 1'b1;
endtask

task automatic host_finish();
  chk.check(host_irq_checked != 0, "o_irq was compared with the model");
  chk.note($sformatf("o_irq compared in %0d clocks", host_irq_checked));
  chk.note($sformatf("IRQ_STATUS clears inside an event window: %0d, bits decided by a read: %0d",
                     hmodel.clears_open, hmodel.clears_decided));
endtask

function automatic void host_check_timing(apb_result_t result);
  longint unsigned placed;
  if (!host_no_waits) return;
  placed = hmodel.host_place(result.setup_edge);
  chk.check(result.done_edge == placed + 2, $sformatf(
            "APB 0x%03h setup at %0d completed at %0d, expected %0d",
            result.addr,
            result.setup_edge,
            result.done_edge,
            placed + 2
            ));
endfunction

// Compare one finished read with the model
function automatic void host_check_read(apb_result_t result, string what);
  logic [31:0] expected;
  logic [31:0] care;
  logic        expected_err;
  if (!result.completed) begin
    chk.check(1'b0, $sformatf("%s read 0x%03h did not complete", what, result.addr));
    return;
  end
  hmodel.read(result.addr, result.done_edge - 1, expected, care, expected_err);
  host_check_timing(result);
  chk.check(result.slverr === expected_err, $sformatf(
            "%s read 0x%03h pslverr %b, expected %b", what, result.addr, result.slverr, expected_err
            ));
  chk.check(!$isunknown(result.rdata) && ((result.rdata ^ expected) & care) == 0, $sformatf(
            "%s read 0x%03h in clock %0d: seen 0x%08h, expected 0x%08h (mask 0x%08h)",
            what,
            result.addr,
            result.done_edge - 1,
            result.rdata,
            expected,
            care
            ));
  hmodel.decide(result.addr, result.done_edge - 1, result.rdata);
endfunction

function automatic void host_check_write(apb_result_t result, string what);
  logic expected_err;
  if (!result.completed) begin
    chk.check(1'b0, $sformatf("%s write 0x%03h did not complete", what, result.addr));
    return;
  end
  hmodel.write(result.addr, result.wdata, result.strb, result.done_edge - 1, expected_err);
  host_check_timing(result);
  chk.check(
      result.slverr === expected_err, $sformatf(
      "%s write 0x%03h pslverr %b, expected %b", what, result.addr, result.slverr, expected_err));
endfunction

task automatic host_read(logic [11:0] addr, output logic [31:0] data, input string what = "");
  apb_result_t result;
  apb.access(1'b0, addr, '0, 4'h0, result);
  host_check_read(result, what);
  data = result.rdata;
endtask

task automatic host_read_only(logic [11:0] addr, input string what = "");
  logic [31:0] data;
  host_read(addr, data, what);
endtask

task automatic host_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                          input string what = "");
  apb_result_t result;
  apb.access(1'b1, addr, data, strb, result);
  host_check_write(result, what);
endtask

task automatic host_write64(logic [11:0] addr, logic [63:0] data, input string what = "");
  host_write(addr, data[31:0], 4'hF, what);
  host_write(addr + 12'h4, data[63:32], 4'hF, what);
endtask

// Read the whole 96-bit time, low word first
task automatic host_read_time(input string what = "", input bit frac_first = 1'b0);
  host_read_only(REG_SYSTIME_LO, what);
  if (frac_first) begin
    host_read_only(REG_SYSTIME_FRAC, what);
    host_read_only(REG_SYSTIME_HI, what);
  end else begin
    host_read_only(REG_SYSTIME_HI, what);
    host_read_only(REG_SYSTIME_FRAC, what);
  end
endtask

// Read every word of the register map
task automatic host_read_map(input string what = "");
  for (int word = 0; word < 1024; word++) host_read_only(12'(word * 4), what);
endtask

// Wait until the model knows the time again after an offset step
task automatic host_wait_known();
  while (!hmodel.time_base.known(tb_if.cycle + 1) || hmodel.irq_unknown != 0) clk_rst.clocks(1);
  clk_rst.clocks(2);
endtask

// ID fields per build
task automatic host_id();
  logic [31:0] data;
  logic [31:0] expected;
  host_start();
  expected = (NUM_PORTS == 4 && SYNC1_EN && NUM_LATCH == 2 && FINE_EN && HOLDOVER_EN &&
              LOOP_DIFF_EN && GBE_EN && RING_EN && ptp_build()) ? 32'hDC13_7F24 :
             (NUM_PORTS == 1 && !SYNC1_EN && NUM_LATCH == 0 && !FINE_EN && !HOLDOVER_EN &&
              !LOOP_DIFF_EN && !GBE_EN && !RING_EN && !ptp_build()) ? 32'hDC13_0001 :
             hmodel.id_value();
  host_read(REG_ID, data, "ID");
  chk.check_eq("ID against the specification's build value", data, expected);
  for (int low = 1; low < 4; low++) host_read_only(REG_ID | 12'(low), "ID with paddr[1:0] set");
  host_write(REG_ID, 32'hFFFF_FFFF, 4'hF, "ID write ignored");
  host_read_only(REG_ID, "ID after write");
  host_finish();
endtask

// Every register at its reset value, and the unmapped words
task automatic host_reset_values();
  host_start();
  chk.note("reading the whole register map after reset");
  host_read_map("reset value");
  chk.check_eq("o_irq after reset", tb_if.irq, 1'b0);
  chk.check_eq("SYNC outputs after reset", {
               tb_if.sync0, tb_if.sync1, tb_if.sync0_fine, tb_if.sync1_fine}, '0);
  chk.check_eq("o_dg_rvalid after reset", tb_if.dg_rvalid, 1'b0);
  chk.note("reset of one clock, then the map again");
  host_start(1);
  host_read_map("reset value after a one-clock reset");
  host_finish();
endtask

// Errors on unmapped words, and writes that must change nothing
task automatic host_map();
  host_start();
  chk.note("writing ones to every unmapped word");
  for (int word = 0; word < 1024; word++)
    if (!hmodel.mapped(12'(word * 4))) host_write(12'(word * 4), $urandom, 4'hF, "unmapped");
  chk.note("writing read-only words");
  foreach (HOST_RO_WORDS[i]) host_write(HOST_RO_WORDS[i], 32'hFFFF_FFFF, 4'hF, "read-only");
  host_read_map("after ignored writes");
  chk.note("unaligned byte addresses");
  for (int n = 0; n < 64; n++) begin
    logic [11:0] addr;
    addr = 12'($urandom);
    host_read_only(addr, "unaligned read");
  end
  host_finish();
endtask

// Byte strobes on the 32-bit RW registers
task automatic host_strobes();
  logic [11:0] rw_words[15];
  rw_words = '{
      REG_CTRL,
      REG_IRQ_ENABLE,
      REG_DELAY,
      REG_FWD1,
      REG_FWD2,
      REG_FWD3,
      REG_FWD_SPEED,
      REG_RFWD1,
      REG_RFWD2,
      REG_RFWD3,
      REG_RING,
      REG_SYNC0_CYCLE,
      REG_SYNC0_WIDTH,
      REG_SYNC1_SHIFT,
      REG_SYNC1_DIV
  };
  host_start();
  foreach (rw_words[i]) begin
    chk.note($sformatf("byte strobes on 0x%03h", rw_words[i]));
    host_write(rw_words[i], 32'hFFFF_FFFF, 4'hF, "all ones");
    host_read_only(rw_words[i], "all ones");
    for (int n = 0; n < 16; n++) begin
      host_write(rw_words[i], $urandom, 4'(n), "strobe pattern");
      host_read_only(rw_words[i], "strobe pattern");
    end
    for (int n = 0; n < 16; n++) begin
      host_write(rw_words[i], $urandom, 4'($urandom), "random strobes");
      host_read_only(rw_words[i], "random strobes");
    end
  end
  chk.note("servo and LATCH words ignore writes while not built");
  for (logic [11:0] addr = 12'h060; addr <= 12'h090; addr += 12'h4) begin
    host_write(addr, 32'h5A5A_A5A5, 4'hF, "servo word");
    host_read_only(addr, "servo word");
  end
  host_write(REG_LATCH_CTRL, 32'h0000_0303, 4'hF, "LATCH_CTRL");
  host_read_only(REG_LATCH_CTRL, "LATCH_CTRL");
  chk.note("byte strobes on OFFSET");
  for (int n = 0; n < 8; n++) begin
    host_write(REG_OFFSET_LO, $urandom, 4'($urandom), "OFFSET_LO strobes");
    host_write(REG_OFFSET_HI, $urandom, 4'($urandom), "OFFSET_HI strobes");
    host_read_only(REG_OFFSET_LO, "OFFSET strobes");
    host_read_only(REG_OFFSET_HI, "OFFSET strobes");
  end
  chk.note("byte strobes on SYNC0_START");
  for (int n = 0; n < 8; n++) begin
    host_write(REG_SYNC0_START_LO, $urandom, 4'($urandom), "SYNC0_START_LO strobes");
    host_write(REG_SYNC0_START_HI, $urandom, 4'($urandom), "SYNC0_START_HI strobes");
    host_read_only(REG_SYNC0_START_LO, "SYNC0_START strobes");
    host_read_only(REG_SYNC0_START_HI, "SYNC0_START strobes");
  end
  host_wait_known();
  host_read_time("after offset steps");
  host_finish();
endtask

// 64-bit snapshots of a running time
task automatic host_snapshot();
  host_start();
  chk.note("fraction before the first low-word read, high word without low word");
  host_read_only(REG_SYSTIME_FRAC, "FRAC before LO");
  host_read_only(REG_SYSTIME_HI, "HI without LO");
  chk.note("low, then high and fraction after random gaps");
  for (int n = 0; n < 40; n++) begin
    host_read_only(REG_SYSTIME_LO, "LO");
    clk_rst.clocks($urandom_range(0, 6));
    if ($urandom_range(0, 1)) begin
      host_read_only(REG_SYSTIME_HI, "HI");
      clk_rst.clocks($urandom_range(0, 3));
      host_read_only(REG_SYSTIME_FRAC, "FRAC");
    end else begin
      host_read_only(REG_SYSTIME_FRAC, "FRAC");
      host_read_only(REG_SYSTIME_FRAC, "FRAC again");
      host_read_only(REG_SYSTIME_HI, "HI");
    end
    host_read_only(REG_SYSTIME_HI, "second HI is current");
  end

  chk.note("high word snapshot across a low-word wrap");
  host_write64(REG_LOAD_LO, 64'h0000_0001_FFFF_FF80, "load near wrap");
  clk_rst.clocks(4);
  host_read_only(REG_SYSTIME_LO, "LO before wrap");
  clk_rst.clocks(120);
  host_read_only(REG_SYSTIME_HI, "HI snapshot from before the wrap");
  host_read_only(REG_SYSTIME_HI, "HI current after the wrap");
  host_read_only(REG_SYSTIME_FRAC, "FRAC stored at LO");
  host_read_only(REG_SYSTIME_LO, "LO after wrap");
  host_read_only(REG_SYSTIME_HI, "HI after wrap");

  chk.note("a low-word read of another register replaces the snapshot");
  host_write64(REG_LOAD_LO, 64'h0000_0004_FFFF_FFC0, "load near wrap");
  clk_rst.clocks(4);
  host_read_only(REG_SYSTIME_LO, "LO of SYSTIME");
  host_read_only(REG_OFFSET_LO, "LO of OFFSET");
  clk_rst.clocks(60);
  host_read_only(REG_SYSTIME_HI, "HI of SYSTIME is current");
  host_read_only(REG_OFFSET_HI, "HI of OFFSET from its snapshot");

  chk.note("a write between low and high read leaves the snapshot");
  host_write64(REG_OFFSET_LO, 64'h0000_0012_0000_0034, "OFFSET");
  host_wait_known();
  host_read_only(REG_OFFSET_LO, "OFFSET_LO snapshot");
  host_write(REG_OFFSET_HI, 32'h0000_0077, 4'hF, "OFFSET_HI alone");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI from before the write");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI current");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO unchanged by a high-word write");
  host_wait_known();
  host_read_time("time after offset steps");
  host_read_time("time after offset steps", 1'b1);
  host_finish();
endtask

// Staging of 64-bit writes, observed through LOAD, STEP and OFFSET
task automatic host_write64_rules();
  host_start();
  chk.note("low then high of LOAD");
  host_write64(REG_LOAD_LO, 64'h0123_4567_89AB_CDEF, "LOAD pair");
  clk_rst.clocks(3);
  host_read_time("after LOAD pair");

  chk.note("high of LOAD alone takes the low bytes as zero");
  host_write(REG_LOAD_HI, 32'h0000_00A5, 4'hF, "LOAD_HI alone");
  clk_rst.clocks(3);
  host_read_time("after LOAD_HI alone");

  chk.note("low of LOAD, high of STEP, then high of LOAD");
  host_write(REG_LOAD_LO, 32'h1111_2222, 4'hF, "LOAD_LO staged");
  host_write(REG_STEP_HI, 32'h0000_0003, 4'hF, "STEP_HI alone");
  clk_rst.clocks(3);
  host_read_time("after STEP_HI alone");
  host_write(REG_LOAD_HI, 32'h0000_0B00, 4'hF, "LOAD_HI with staged low word");
  clk_rst.clocks(3);
  host_read_time("after LOAD_HI with staged low");

  chk.note("low of LOAD, low of STEP, high of LOAD, high of STEP");
  host_write(REG_LOAD_LO, 32'h3333_4444, 4'hF, "LOAD_LO");
  host_write(REG_STEP_LO, 32'h0000_1000, 4'hF, "STEP_LO displaces it");
  host_write(REG_LOAD_HI, 32'h0000_0C00, 4'hF, "LOAD_HI without low word");
  clk_rst.clocks(3);
  host_read_time("after LOAD_HI without low");
  host_write(REG_STEP_HI, 32'h0000_0000, 4'hF, "STEP_HI with staged low word");
  clk_rst.clocks(3);
  host_read_time("after STEP with staged low");

  chk.note("low of LOAD twice, with strobes");
  host_write(REG_LOAD_LO, 32'hFFFF_FFFF, 4'hF, "LOAD_LO first");
  host_write(REG_LOAD_LO, 32'h5566_7788, 4'h5, "LOAD_LO second");
  host_write(REG_LOAD_HI, 32'h99AA_BBCC, 4'hA, "LOAD_HI strobes");
  clk_rst.clocks(3);
  host_read_time("after LOAD with strobes");

  chk.note("reads and 32-bit writes between low and high");
  host_write(REG_LOAD_LO, 32'h0F0F_0F0F, 4'hF, "LOAD_LO");
  host_read_only(REG_ID, "read between");
  host_read_only(REG_OFFSET_LO, "64-bit read between");
  host_write(REG_IRQ_ENABLE, 32'h0000_0000, 4'hF, "32-bit write between");
  host_write(REG_DELAY, 32'h0000_1234, 4'hF, "32-bit write between");
  host_write(REG_LOAD_HI, 32'h0000_0D00, 4'hF, "LOAD_HI");
  clk_rst.clocks(3);
  host_read_time("after LOAD across other accesses");

  chk.note("a low-word write of read-only SYSTIME displaces the staging");
  host_write(REG_LOAD_LO, 32'h7777_7777, 4'hF, "LOAD_LO");
  host_write(REG_SYSTIME_LO, 32'h1234_5678, 4'hF, "SYSTIME_LO write");
  host_write(REG_LOAD_HI, 32'h0000_0E00, 4'hF, "LOAD_HI");
  clk_rst.clocks(3);
  host_read_time("after displaced staging");
  host_write(REG_SYSTIME_HI, 32'h1234_5678, 4'hF, "SYSTIME_HI write ignored");
  clk_rst.clocks(3);
  host_read_time("after SYSTIME_HI write");

  chk.note("a high-word write with no strobe requests nothing");
  host_write(REG_LOAD_LO, 32'h8888_8888, 4'hF, "LOAD_LO");
  host_write(REG_LOAD_HI, 32'h0000_0F00, 4'h0, "LOAD_HI no strobe");
  clk_rst.clocks(3);
  host_read_time("after LOAD_HI without strobes");
  host_write(REG_LOAD_HI, 32'h0000_0F00, 4'hF, "LOAD_HI after an emptied staging");
  clk_rst.clocks(3);
  host_read_time("after LOAD_HI");

  chk.note("OFFSET pairs and strobes");
  host_write(REG_OFFSET_LO, 32'hAAAA_AAAA, 4'hF, "OFFSET_LO");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO not written while staged");
  host_write(REG_OFFSET_HI, 32'h0000_0001, 4'hF, "OFFSET_HI");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO after pair");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI after pair");
  host_wait_known();
  host_write(REG_OFFSET_LO, 32'h0000_00FF, 4'h1, "OFFSET_LO byte 0");
  host_write(REG_OFFSET_HI, 32'hFFFF_FFFF, 4'h0, "OFFSET_HI no strobe");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO byte 0");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI kept");
  host_wait_known();
  host_read_time("after offset steps");
  host_read_only(REG_IRQ_STATUS, "IRQ_STATUS after loads and steps");
  host_finish();
endtask

// Host steps and loads around the low-word wrap
task automatic host_step();
  logic [63:0] steps[8];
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
  host_start();
  foreach (steps[s]) begin
    steps[7] = {$urandom, $urandom};
    chk.note($sformatf("step by 0x%016h near the low-word wrap", steps[s]));
    for (int j = 0; j < 24; j++) begin
      logic [63:0] base;
      base = 64'h0000_0007_0000_0000 - 64'(j) - 64'd12;
      host_write64(REG_LOAD_LO, base, "load");
      host_write64(REG_STEP_LO, steps[s], "step");
      clk_rst.clocks(j % 3);
      host_read_time("after step", j[0]);
      host_read_only(REG_SYSTIME_LO, "LO again");
      host_read_only(REG_SYSTIME_HI, "HI again");
    end
    host_read_only(REG_IRQ_STATUS, "IRQ_STEP");
    host_write(REG_IRQ_STATUS, 32'h0000_4000, 4'hF, "clear IRQ_STEP");
    clk_rst.clocks(4);
    host_read_only(REG_IRQ_STATUS, "IRQ_STEP cleared");
  end

  chk.note("loads that land just before the low-word wrap");
  for (int j = 0; j < 32; j++) begin
    host_write64(REG_LOAD_LO, 64'h0000_1234_FFFF_FFFF - 64'(j), "load in the carry window");
    clk_rst.clocks($urandom_range(0, 4));
    host_read_time("carry window", j[0]);
    host_read_time("carry window");
  end

  chk.note("steps over the whole 64-bit range");
  for (int n = 0; n < 40; n++) begin
    host_write64(REG_STEP_LO, {$urandom, $urandom}, "random step");
    clk_rst.clocks($urandom_range(0, 5));
    host_read_time("random step");
  end
  host_finish();
endtask

// Zero steps are dropped, loads of zero land
task automatic host_zero_step();
  host_start();
  host_write(REG_IRQ_ENABLE, 32'h0000_4000, 4'hF, "enable IRQ_STEP");
  host_write64(REG_LOAD_LO, 64'h0000_0000_1000_0000, "load");
  clk_rst.clocks(4);
  host_write(REG_IRQ_STATUS, 32'h0000_4000, 4'hF, "clear IRQ_STEP");
  clk_rst.clocks(4);
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP clear");

  chk.note("zero step, whole pair");
  host_write64(REG_STEP_LO, 64'h0, "zero step");
  clk_rst.clocks(8);
  host_read_only(REG_IRQ_STATUS, "no IRQ_STEP after zero step");
  host_read_time("time after zero step");

  chk.note("zero step, high word alone and unwritten bytes");
  host_write(REG_STEP_HI, 32'h0, 4'hF, "zero STEP_HI alone");
  host_write(REG_STEP_LO, 32'hFFFF_FFFF, 4'h0, "STEP_LO without strobes");
  host_write(REG_STEP_HI, 32'hFFFF_FFFF, 4'h0, "STEP_HI without strobes");
  host_write(REG_STEP_LO, 32'hFFFF_FF00, 4'h1, "STEP_LO zero byte");
  host_write(REG_STEP_HI, 32'hFFFF_FF00, 4'h1, "STEP_HI zero byte");
  clk_rst.clocks(8);
  host_read_only(REG_IRQ_STATUS, "no IRQ_STEP after zero steps");
  host_read_time("time after zero steps");

  chk.note("writing the offset in force again");
  host_write64(REG_OFFSET_LO, 64'h0, "same offset");
  clk_rst.clocks(60);
  host_read_only(REG_IRQ_STATUS, "no IRQ_STEP after same offset");
  host_read_time("time after same offset");

  chk.note("a load of zero lands and strobes");
  host_write64(REG_LOAD_LO, 64'h0, "load of zero");
  clk_rst.clocks(8);
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP after load of zero");
  host_read_time("time after load of zero");
  host_finish();
endtask

// Sample o_irq in the low phase of clock edge_number
task automatic host_expect_irq(longint unsigned edge_number, logic expected, string what);
  clk_rst.before_edge(edge_number);
  chk.check(tb_if.irq === expected, $sformatf(
            "%s: o_irq in clock %0d is %b, expected %b", what, edge_number, tb_if.irq, expected));
endtask

// Interrupt status, enable, write-one-to-clear and o_irq timing
task automatic host_irq();
  apb_result_t     result;
  longint unsigned path;
  host_start();
  chk.note("enable and mask");
  host_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, "enable all");
  host_read_only(REG_IRQ_ENABLE, "enable all");
  host_read_only(REG_IRQ_STATUS, "nothing pending");
  host_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, "clear nothing");
  chk.check_eq("o_irq with nothing pending", tb_if.irq, 1'b0);

  chk.note("IRQ_STEP rises two clocks after the strobe clock");
  host_write(REG_LOAD_LO, 32'h0000_1000, 4'hF, "LOAD_LO");
  apb.access(1'b1, REG_LOAD_HI, 32'h0, 4'hF, result);
  host_check_write(result, "LOAD_HI");
  path = result.done_edge - 1;
  host_expect_irq(path + 4, 1'b0, "before the event");
  host_expect_irq(path + 5, 1'b1, "two clocks after the strobe clock");
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP set");

  chk.note("clear with strobes off, with zero data, then a real clear");
  host_write(REG_IRQ_STATUS, 32'h0000_4000, 4'hC, "W1C byte 1 off");
  host_write(REG_IRQ_STATUS, 32'h0000_0000, 4'hF, "W1C zero data");
  host_write(REG_IRQ_STATUS, 32'hFFFF_BFFF, 4'hF, "W1C other bits");
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP still set");
  apb.access(1'b1, REG_IRQ_STATUS, 32'h0000_4000, 4'h2, result);
  host_check_write(result, "W1C IRQ_STEP");
  host_expect_irq(result.done_edge + 1, 1'b0, "clock after the clearing transfer");
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP clear");

  chk.note("masked status, then enabled");
  host_write(REG_IRQ_ENABLE, 32'h0000_3FFF, 4'hF, "IRQ_STEP masked");
  host_write64(REG_STEP_LO, 64'h5, "step");
  clk_rst.clocks(8);
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP set while masked");
  chk.check_eq("o_irq masked", tb_if.irq, 1'b0);
  apb.access(1'b1, REG_IRQ_ENABLE, 32'h0000_4000, 4'h2, result);
  host_check_write(result, "IRQ_STEP enabled");
  host_expect_irq(result.done_edge + 1, 1'b1, "enable seen");
  host_write(REG_IRQ_ENABLE, 32'h0000_0000, 4'hF, "all masked");
  clk_rst.clocks(1);
  chk.check_eq("o_irq after masking", tb_if.irq, 1'b0);
  host_write(REG_IRQ_ENABLE, 32'h0000_4000, 4'hF, "IRQ_STEP enabled");

  chk.note("event and clear of the same bit in one clock");
  host_write(REG_LOAD_LO, 32'h0000_2000, 4'hF, "LOAD_LO");
  apb.access(1'b1, REG_LOAD_HI, 32'h0, 4'hF, result);
  host_check_write(result, "LOAD_HI");
  path = result.done_edge - 1;
  apb.access(1'b1, REG_IRQ_STATUS, 32'h0000_4000, 4'hF, result);
  host_check_write(result, "W1C in the strobe clock");
  chk.check_eq("clear lands in the strobe clock", result.done_edge - 1, path + 3);
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP stays set");
  clk_rst.clocks(2);
  chk.check_eq("o_irq stays high", tb_if.irq, 1'b1);

  chk.note("clear, then event and clear in one clock from a clear bit");
  host_write(REG_IRQ_STATUS, 32'h0000_4000, 4'hF, "W1C");
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP clear");
  host_write(REG_STEP_LO, 32'h0000_0010, 4'hF, "STEP_LO");
  apb.access(1'b1, REG_STEP_HI, 32'h0, 4'hF, result);
  host_check_write(result, "STEP_HI");
  apb.access(1'b1, REG_IRQ_STATUS, 32'h0000_4000, 4'hF, result);
  host_check_write(result, "W1C in the strobe clock");
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP set");
  host_write(REG_IRQ_STATUS, 32'h0000_4000, 4'hF, "W1C");
  host_read_only(REG_IRQ_STATUS, "IRQ_STEP clear");
  clk_rst.clocks(3);
  chk.check_eq("o_irq low after the clear", tb_if.irq, 1'b0);
  host_finish();
endtask

// Reset alone, in mid-access and with a running time
task automatic host_reset_mid_access(bit write, logic [11:0] addr, logic [31:0] data,
                                     int unsigned reset_at, int unsigned reset_clocks, string what);
  apb_result_t     result;
  longint unsigned first_edge;
  longint unsigned setup_edge;
  clk_rst.drive_point();
  setup_edge = tb_if.cycle + 1;
  host_irq_check_en = 1'b0;
  fork
    apb.access(write, addr, data, 4'hF, result);
    begin
      clk_rst.before_edge(setup_edge + reset_at);
      tb_if.rst_n = 1'b0;
      clk_rst.clocks(reset_clocks);
      tb_if.rst_n = 1'b1;
      first_edge  = tb_if.cycle + 1;
      hmodel.reset(first_edge);
    end
  join
  host_irq_check_en = 1'b1;
  chk.check(result.completed, {what, ": transfer completed after reset"});
  chk.check_eq({what, ": completion two clocks after reset"}, result.done_edge, first_edge + 2);
  host_no_waits = 1'b0;
  if (write) host_check_write(result, what);
  else host_check_read(result, what);
  host_no_waits = 1'b1;
endtask

// Write a high word and hold reset for reset_clocks from clock c + after,
// where c is the clock in which the write is on the register path. With after
// = 1 reset meets the completion clock, so the transfer is taken up again.
task automatic host_cut_by_reset(logic [11:0] addr, logic [31:0] data, int unsigned after,
                                 int unsigned reset_clocks, string what);
  apb_result_t     result;
  longint unsigned path;
  longint unsigned first_edge;
  clk_rst.drive_point();
  path = tb_if.cycle + 2;
  host_irq_check_en = 1'b0;
  fork
    begin
      apb.access(1'b1, addr, data, 4'hF, result);
      if (after == 1) host_no_waits = 1'b0;
      host_check_write(result, what);
      host_no_waits = 1'b1;
    end
    begin
      clk_rst.before_edge(path + after);
      tb_if.rst_n = 1'b0;
      clk_rst.clocks(reset_clocks);
      tb_if.rst_n = 1'b1;
      first_edge  = tb_if.cycle + 1;
      hmodel.reset(first_edge);
    end
  join
  host_irq_check_en = 1'b1;
  chk.check(result.completed, {what, ": transfer completed"});
  if (after == 1)
    chk.check_eq({what, ": completion two clocks after reset"}, result.done_edge, first_edge + 2);
  else chk.check_eq({what, ": completion before reset"}, result.done_edge, path + 1);
endtask

task automatic host_reset();
  host_start();
  chk.note("state before reset: registers, staging, snapshot, interrupts");
  host_write(REG_CTRL, 32'h3, 4'hF, "CTRL");
  host_write(REG_IRQ_ENABLE, 32'hFFFF, 4'hF, "IRQ_ENABLE");
  host_write(REG_DELAY, 32'h0012_3456, 4'hF, "DELAY");
  host_write(REG_FWD1, 32'h0000_0456, 4'hF, "FWD1");
  host_write(REG_FWD_SPEED, 32'h0000_003F, 4'hF, "FWD_SPEED");
  host_write(REG_RX_ARM, 32'h1, 4'hF, "RX_ARM");
  host_write64(REG_LOAD_LO, 64'h0000_0100_0000_0000, "LOAD");
  host_write64(REG_OFFSET_LO, 64'h0000_0000_0000_1000, "OFFSET");
  host_read_only(REG_SYSTIME_LO, "snapshot before reset");
  host_write(REG_LOAD_LO, 32'hDEAD_BEEF, 4'hF, "staged before reset");
  clk_rst.clocks(20);
  chk.check_eq("o_irq before reset", tb_if.irq, 1'b1);

  chk.note("reset with everything set");
  host_start(5);
  host_read_only(REG_SYSTIME_HI, "SYSTIME_HI after reset has no snapshot");
  host_read_only(REG_SYSTIME_FRAC, "SYSTIME_FRAC after reset is zero");
  host_write(REG_LOAD_HI, 32'h0000_0200, 4'hF, "LOAD_HI after reset has no staged word");
  clk_rst.clocks(3);
  host_read_time("time after load");
  host_start(3);
  host_read_map("reset value after traffic");

  chk.note("reset in the clocks up to the landing of a load");
  for (int k = 1; k <= 3; k++) begin
    host_write(REG_LOAD_LO, 32'h0000_4000, 4'hF, "LOAD_LO");
    host_cut_by_reset(REG_LOAD_HI, 32'h10, k, 2, $sformatf("LOAD_HI, reset at clock c+%0d", k));
    host_read_time($sformatf("time after a load cut by reset at clock c+%0d", k));
    host_read_only(REG_IRQ_STATUS, "IRQ_STATUS after a load cut by reset");
  end

  chk.note("reset in the clocks up to the landing of an offset step");
  for (int k = 1; k <= 8; k += 3) begin
    host_write(REG_OFFSET_LO, 32'h0000_0000, 4'hF, "OFFSET_LO");
    host_cut_by_reset(REG_OFFSET_HI, 32'h0000_0100, k, 2, $sformatf(
                      "OFFSET_HI, reset at clock c+%0d", k));
    clk_rst.clocks(SEQ_BUDGET + 8);
    host_wait_known();
    host_read_time($sformatf("time after an offset write cut by reset at clock c+%0d", k));
    host_read_only(REG_OFFSET_HI, "OFFSET after reset");
    host_read_only(REG_IRQ_STATUS, "IRQ_STATUS after an offset write cut by reset");
  end

  chk.note("reset in the access phase of a transfer");
  for (int at = 1; at <= 2; at++) begin
    host_reset_mid_access(1'b1, REG_IRQ_ENABLE, 32'h0000_4000 | 32'(at), at, 4, $sformatf(
                          "IRQ_ENABLE write, reset in access clock %0d", at));
    host_read_only(REG_IRQ_ENABLE, "write landed after reset");
    host_reset_mid_access(1'b0, REG_SYSTIME_LO, 32'h0, at, 3, $sformatf(
                          "SYSTIME_LO read, reset in access clock %0d", at));
    host_read_only(REG_SYSTIME_FRAC, "fraction of the read taken up after reset");
    host_read_only(REG_SYSTIME_HI, "high word of the read taken up after reset");
    host_write(REG_LOAD_LO, 32'h0000_5555, 4'hF, "LOAD_LO");
    host_reset_mid_access(1'b1, REG_LOAD_HI, 32'h0000_0001, at, 2, $sformatf(
                          "LOAD_HI write, reset in access clock %0d", at));
    clk_rst.clocks(3);
    host_read_time("time after load taken up after reset");
    host_reset_mid_access(1'b0, 12'h010, 32'h0, at, 1, $sformatf(
                          "unmapped read, reset in access clock %0d", at));
  end
  host_finish();
endtask

// A transfer whose setup phase is the first clock after reset
task automatic host_first_clock();
  apb_result_t result;
  host_start();
  chk.note("SYSTIME_LO read in the first clock after reset");
  host_start(4);
  apb.access(1'b0, REG_SYSTIME_LO, '0, 4'h0, result);
  chk.check_eq("setup in the first clock", result.setup_edge, hmodel.time_base.ref_edge);
  host_check_read(result, "first-clock SYSTIME_LO");
  host_read_only(REG_SYSTIME_FRAC, "fraction of the first-clock read");
  host_read_only(REG_SYSTIME_HI, "high word of the first-clock read");

  chk.note("write in the first clock after reset");
  host_start(4);
  apb.access(1'b1, REG_IRQ_ENABLE, 32'h0000_4000, 4'hF, result);
  chk.check_eq("setup in the first clock", result.setup_edge, hmodel.time_base.ref_edge);
  host_check_write(result, "first-clock IRQ_ENABLE");
  host_read_only(REG_IRQ_ENABLE, "IRQ_ENABLE");

  chk.note("LOAD pair starting in the first clock after reset");
  host_start(2);
  apb.access(1'b1, REG_LOAD_LO, 32'h0000_0100, 4'hF, result);
  chk.check_eq("setup in the first clock", result.setup_edge, hmodel.time_base.ref_edge);
  host_check_write(result, "first-clock LOAD_LO");
  host_write(REG_LOAD_HI, 32'h0000_0000, 4'hF, "LOAD_HI");
  clk_rst.clocks(3);
  host_read_time("time after first-clock load");

  chk.note("unmapped read in the first clock after reset");
  host_start(1);
  apb.access(1'b0, 12'h014, '0, 4'h0, result);
  chk.check_eq("setup in the first clock", result.setup_edge, hmodel.time_base.ref_edge);
  host_check_read(result, "first-clock unmapped");

  chk.note("ID read in the first clock after reset");
  host_start(1);
  apb.access(1'b0, REG_ID, '0, 4'h0, result);
  host_check_read(result, "first-clock ID");
  host_finish();
endtask

// Datagram read strobes inside an open frame, checked for their return clock
bit host_dg_noise_en;
bit host_dg_noise_run;

// Stop random strobes a clock ahead of the start of frame, because the strobe
// thread may already have driven one for the next edge in this low phase.
// The caller turns them on again.
task automatic host_open_frame();
  if (host_dg_noise_run) begin
    host_dg_noise_en = 1'b0;
    clk_rst.drive_point();
    clk_rst.clocks(1);
  end
  clk_rst.drive_point();
  tb_if.sof_valid = 4'b0001;
  tb_if.sof_phase = 4'($urandom);
  hmodel.dg_start_of_frame(tb_if.cycle + 1);
  clk_rst.clocks(1);
  tb_if.sof_valid = '0;
  clk_rst.clocks(SEQ_BUDGET + 8);
endtask

task automatic host_dg_noise();
  longint unsigned strobes  [$];
  longint unsigned count;
  longint unsigned dropped;
  longint unsigned sof_edge;
  bit              sof_seen;
  bit              room;
  bit              driven;
  count    = 0;
  driven   = 1'b0;
  dropped  = 0;
  sof_edge = 0;
  sof_seen = 1'b0;
  while (host_dg_noise_run) begin
    @(posedge clk);

    // Note the last port-0 start of frame, in reset too
    if (tb_if.sof_valid[0] !== 1'b0) begin
      sof_edge = tb_if.cycle + 1;
      sof_seen = 1'b1;
    end

    // Check the return of a strobe four clocks back
    if (strobes.size() != 0 && strobes[0] + DG_RD_LATENCY == tb_if.cycle + 1) begin
      chk.check(tb_if.dg_rvalid === 1'b1, $sformatf(
                "o_dg_rvalid at edge %0d for the strobe at %0d", tb_if.cycle + 1, strobes[0]));
      void'(strobes.pop_front());
      count++;
    end else if (tb_if.dg_rvalid !== 1'b0) begin
      chk.check(1'b0, $sformatf("o_dg_rvalid without a strobe at edge %0d", tb_if.cycle + 1));
    end

    // Take the strobe of this edge, or drop everything in reset
    if (tb_if.rst_n !== 1'b1) begin
      dropped += strobes.size();
      strobes.delete();
    end else if (tb_if.dg_valid === 1'b1 && tb_if.dg_read === 1'b1) begin
      strobes.push_back(tb_if.cycle + 1);
    end

    // Release only a strobe of this thread, so that other strobes can be
    // driven while it runs
    @(negedge clk);
    if (driven) begin
      tb_if.dg_valid = 1'b0;
      tb_if.dg_read = 1'b0;
      driven = 1'b0;
    end

    // Keep the first strobe SEQ_BUDGET clocks after the start of frame
    room = !sof_seen || tb_if.cycle + 1 >= sof_edge + SEQ_BUDGET;
    if (host_dg_noise_en && room && $urandom_range(0, 2) == 0) begin
      logic [11:0] addr;
      addr = 12'($urandom);
      if ($urandom_range(0, 1)) addr = {3'b000, addr[8:0]};
      tb_if.dg_valid = 1'b1;
      tb_if.dg_read  = 1'b1;
      tb_if.dg_write = 1'b0;
      tb_if.dg_addr  = addr;
      driven = 1'b1;
    end
  end
  chk.note($sformatf("%0d datagram reads returned, %0d cut by reset", count, dropped));
endtask

// Stop the datagram strobes and let their returns drain
task automatic host_dg_quiet();
  host_dg_noise_en = 1'b0;
  clk_rst.clocks(DG_RD_LATENCY + 2);
endtask

// Clocks from a frame end to the next start of frame, and datagram pair arms
// committed in a random run
localparam int FRAME_GAP = 48;
int unsigned host_dg_arms;

// Random host traffic against the model
task automatic host_random();
  host_random_run(1'b0);
endtask

task automatic host_random_dg();
  host_random_run(1'b1);
endtask

task automatic host_random_run(bit with_datagrams);
  int unsigned        ops;
  logic        [11:0] pick [$];
  bit                 busy;
  int unsigned        captures;
  int unsigned        stale_sets;
  bit                 ptp_window;
  // Give the run with datagrams twice the accesses, half of them in windows
  // between resets that carry PTP frames
  if (!$value$plusargs("OPS=%d", ops)) ops = with_datagrams ? 6000 : 3000;
  pick = '{
      REG_ID,
      REG_CTRL,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_SYSTIME_LO,
      REG_SYSTIME_HI,
      REG_SYSTIME_FRAC,
      REG_LOAD_LO,
      REG_LOAD_HI,
      REG_STEP_LO,
      REG_STEP_HI,
      REG_TRIM,
      REG_DELAY,
      REG_TIME_DIFF,
      REG_OFFSET_LO,
      REG_OFFSET_HI,
      REG_DG_STATUS,
      REG_DG_IGNORED,
      REG_SERVO_STATUS,
      REG_HOST_TRIM,
      REG_SERVO_GAIN,
      REG_RX_ARM,
      REG_RX_STATUS,
      REG_RX0_LO,
      REG_RX0_HI,
      REG_RX1,
      REG_RX3,
      REG_RX_FRAC,
      REG_LOOP2,
      REG_FWD1,
      REG_FWD2,
      REG_FWD3,
      REG_SYNC0_NEXT_LO,
      REG_SYNC0_NEXT_HI,
      REG_SYNC_STATUS,
      REG_SYNC0_START_LO,
      REG_SYNC0_START_HI,
      REG_SYNC0_CYCLE,
      REG_SYNC0_WIDTH,
      REG_SYNC1_SHIFT,
      REG_SYNC1_DIV,
      REG_SYNC1_NEXT_HI,
      REG_LATCH0_RISE_LO,
      REG_LATCH0_RISE_HI,
      REG_LATCH_CTRL,
      12'h010,
      12'h02C,
      12'h044,
      12'h12C,
      12'h13C,
      REG_RFWD2,
      REG_RING,
      REG_LINK,
      12'h154,
      12'h308,
      12'hFFC,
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
      REG_PAIR_FRAC,
      12'h414,
      12'h430,
      12'h45C
  };
  captures = 0;
  stale_sets = 0;
  host_dg_arms = 0;
  host_start();
  if (with_datagrams) begin
    host_no_waits = 1'b0;
    host_open_frame();
    host_dg_noise_run = 1'b1;
    host_dg_noise_en  = 1'b1;
    fork
      host_dg_noise();
    join_none
  end
  chk.note($sformatf(
           "%0d random accesses%s", ops, with_datagrams ? " with datagram reads and resets" : ""));
  for (int n = 0; n < ops; n++) begin
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int unsigned kind;

    if (n % 500 == 0) chk.note($sformatf("access %0d", n));
    // Send PTP frames in every other window between resets. The start of frame
    // of a PTP frame would complete a waiting receive measurement with receive
    // times the model does not hold, so these windows make no host arm of RX_ARM.
    ptp_window = with_datagrams && ((n + 1) / 700) % 2 == 1;
    if (ptp_window && n % 100 == 50) host_ptp_frame();
    if (with_datagrams && n % 700 == 699) begin
      captures += hmodel.ptp.captures;
      stale_sets += hmodel.ptp.stale_sets;
      if (n % 1400 == 699) host_dg_quiet();
      host_reset_mid_access($urandom_range(0, 1), pick[$urandom_range(0, 6)] | 12'h4, $urandom,
                            $urandom_range(1, 2), $urandom_range(1, 6), "random reset");
      host_no_waits = 1'b0;
      host_open_frame();
      host_dg_noise_en = 1'b1;
    end
    addr = pick[$urandom_range(0, pick.size()-1)];
    if ($urandom_range(0, 15) == 0) addr = 12'($urandom);
    kind = $urandom_range(0, 99);
    data = $urandom;
    strb = $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hF;

    // Keep time commands small and clear of an open offset window
    busy = !hmodel.time_base.known(tb_if.cycle + 8) || hmodel.irq_unknown != 0;
    if (addr[11:3] == REG_STEP_LO[11:3] && $urandom_range(0, 1)) data = $urandom_range(0, 3) - 1;
    if (addr[11:3] == REG_OFFSET_LO[11:3])
      data = $urandom_range(0, 2) == 0 ? 32'h0 : 32'($urandom_range(0, 1000));
    if (addr[11:2] == REG_IRQ_STATUS[11:2] && $urandom_range(0, 1)) data = 32'h0000_4000;
    if (addr[11:3] == REG_SYSTIME_LO[11:3] && kind < 60) kind = 100;

    // Keep PTP steps near zero, trims mostly inside the clamp and the pair
    // mostly the host's, and write some PTP commands as whole 64-bit pairs
    if (addr[11:3] == REG_PTP_STEP_LO[11:3] && $urandom_range(0, 1)) data = $urandom_range(0, 3) - 1;
    if (addr == REG_PTP_CTRL) data[8] = $urandom_range(0, with_datagrams ? 1 : 3) == 0;
    if (addr == REG_PTP_TRIM && $urandom_range(0, 3) != 0)
      data = $urandom_range(0, 2 * TRIM_CLAMP_MAX) - TRIM_CLAMP_MAX;
    if ((addr == REG_PTP_LOAD_LO || addr == REG_PTP_STEP_LO) && kind < 55 && $urandom_range(0, 1)) begin
      logic [63:0] command;
      command = {$urandom, data};
      if (addr == REG_PTP_STEP_LO && $urandom_range(0, 1)) command = 64'(signed'(data));
      host_write64(addr, command, "random PTP command");
      kind = 101;
    end

    if (kind < 55) begin
      if (busy && (addr[11:3] == REG_LOAD_LO[11:3] || addr[11:3] == REG_STEP_LO[11:3] ||
                   addr[11:3] == REG_OFFSET_LO[11:3] || addr[11:2] == REG_IRQ_STATUS[11:2]))
        host_read_only(addr, "random read instead of write");
      else if (addr >= REG_SYNC_CTRL && addr < REG_SYNC0_START_LO && addr[11:2] != REG_SYNC_STATUS[11:2])
        host_read_only(addr, "random read of a SYNC word");
      else if (ptp_window && addr[11:2] == REG_RX_ARM[11:2])
        host_read_only(addr, "random read of RX_ARM");
      else host_write(addr, data, strb, "random write");
    end else if (kind < 100) begin
      host_read_only(addr, "random read");
    end else if (kind == 100) begin
      host_read_time("random time read", $urandom_range(0, 1));
    end
    if ($urandom_range(0, 7) == 0) clk_rst.clocks($urandom_range(1, 40));
  end
  if (with_datagrams) host_dg_quiet();
  host_wait_known();
  host_read_time("final time");
  host_read_map("final map");
  host_dg_noise_run = 1'b0;
  host_no_waits = 1'b1;

  // Count the pairs the model took, which the reads above compared
  captures += hmodel.ptp.captures;
  stale_sets += hmodel.ptp.stale_sets;
  chk.note($sformatf("%0d time pairs taken, %0d datagram arms committed, STALE set %0d times", captures,
                     host_dg_arms, stale_sets));
  if (hmodel.ptp.ptp_en) chk.check(captures > 0, "random accesses took a time pair");
  if (hmodel.ptp.ptp_en && with_datagrams) chk.check(host_dg_arms > 0, "a datagram arm was committed");
  host_finish();
endtask

// Close the open frame, and in a frame of their own read PTP words by datagram
// against the model, write bytes of the PTP block and end the frame good or
// bad. The reads of the noise thread are not in the model, so checked reads
// go first in a frame.
task automatic host_ptp_frame();
  logic            [11:0] addr;
  logic            [11:3] group;
  logic            [63:0] group_data;
  longint unsigned        n;
  longint unsigned        path;
  bit                     ok;
  host_dg_quiet();
  host_dg_frame_end();
  clk_rst.clocks(FRAME_GAP);
  host_open_frame();

  // Read bytes of the PTP block
  group = '0;
  group_data = '0;
  repeat ($urandom_range(1, 3)) begin
    addr = REG_PTP_CTRL + 12'($urandom_range(0, 'h5F));
    clk_rst.drive_point();
    n = tb_if.cycle + 1;
    tb_if.dg_valid = 1'b1;
    tb_if.dg_read  = 1'b1;
    tb_if.dg_write = 1'b0;
    tb_if.dg_addr  = addr;
    path = hmodel.dg_read_strobe(addr, n);
    clk_rst.clocks(1);
    tb_if.dg_valid = 1'b0;
    tb_if.dg_read  = 1'b0;
    clk_rst.before_edge(n + DG_RD_LATENCY);
    @(posedge clk);
    if (path != 0) begin
      group = addr[11:3];
      group_data = hmodel.peek_group(group, path);
    end
    chk.check(tb_if.dg_rvalid === 1'b1 && tb_if.dg_rdata === group_data[8*addr[2:0]+:8], $sformatf(
              "datagram read of PTP byte 0x%03h at edge %0d: rvalid %b data 0x%02h, expected 0x%02h",
              addr, n, tb_if.dg_rvalid, tb_if.dg_rdata, group_data[8*addr[2:0]+:8]));
  end

  // Arm the pair, with an ignored write to another PTP byte now and then
  if ($urandom_range(0, 2) == 0) host_dg_write(REG_PTP_CTRL + 12'($urandom_range(0, 'h43)), 8'($urandom));
  repeat ($urandom_range(1, 2)) host_dg_write(REG_PAIR_ARM, 8'($urandom));

  // End the frame good or bad and let a committed arm act
  ok = $urandom_range(0, 3) != 0;
  if (ok && hmodel.ptp.dg_staged) host_dg_arms++;
  clk_rst.clocks(2);
  clk_rst.drive_point();
  tb_if.dg_frame_end = 1'b1;
  tb_if.dg_frame_ok  = ok;
  hmodel.dg_frame_end(ok, tb_if.cycle + 1);
  clk_rst.clocks(1);
  tb_if.dg_frame_end = 1'b0;
  tb_if.dg_frame_ok  = 1'b0;
  clk_rst.clocks(FRAME_GAP);
  host_open_frame();
  host_dg_noise_en = 1'b1;
endtask

// Offset steps land within the sequencer budget and sum up exactly
task automatic host_offset_step();
  logic            [63:0] values       [7];
  apb_result_t            result;
  longint unsigned        path;
  longint unsigned        first_with;
  longint unsigned        last_without;
  logic            [63:0] old_offset;
  logic            [63:0] step;
  values = '{
      64'h1,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h1_0000_0000,
      64'hFFFF_FFFF_0000_0000,
      64'h0000_0000_0001_0000,
      64'h0,
      64'h0
  };
  values[6] = {$urandom, $urandom};
  host_start();
  host_write(REG_IRQ_ENABLE, 32'h0000_4000, 4'hF, "enable IRQ_STEP");
  host_write64(REG_LOAD_LO, 64'h0000_0003_FFFF_FF00, "load near wrap");
  clk_rst.clocks(4);
  foreach (values[v]) begin
    old_offset = hmodel.offset;
    step = values[v] - old_offset;
    chk.note($sformatf("OFFSET from 0x%016h to 0x%016h", old_offset, values[v]));
    host_write(REG_OFFSET_LO, values[v][31:0], 4'hF, "OFFSET_LO");
    apb.access(1'b1, REG_OFFSET_HI, values[v][63:32], 4'hF, result);
    host_check_write(result, "OFFSET_HI");
    path = result.done_edge - 1;
    first_with = 0;
    last_without = 0;
    repeat (22) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [63:0] with_step;
      apb.access(1'b0, REG_SYSTIME_LO, '0, 4'h0, result);
      host_check_read(result, "LO in the offset window");
      low = result.rdata;
      with_step = hmodel.time_base.at(result.done_edge - 1) >> 32;
      apb.access(1'b0, REG_SYSTIME_HI, '0, 4'h0, result);
      host_check_read(result, "HI in the offset window");
      high = result.rdata;
      if ({high, low} == with_step) begin
        if (first_with == 0) first_with = result.done_edge - 4;
      end else if ({high, low} == with_step - step) begin
        last_without = result.done_edge - 4;
        chk.check(
            first_with == 0 || step == 0, $sformatf(
            "time without the step at clock %0d after it showed at %0d", last_without, first_with));
      end else begin
        chk.check(
            1'b0, $sformatf(
            "time 0x%016h is neither 0x%016h nor 0x%016h", {high, low}, with_step, with_step - step
            ));
      end
    end
    if (step == 0) begin
      chk.check(last_without == 0, "no step for the offset in force");
    end else begin
      chk.check(first_with != 0, "offset step landed");
      chk.check(first_with <= path + 1 + SEQ_BUDGET + 3 + 2, $sformatf(
                "offset step written in clock %0d first seen in clock %0d", path, first_with));
      chk.note($sformatf(
               "offset step written in clock %0d, first seen in clock %0d", path, first_with));
    end
    host_wait_known();
    host_read_time("after the offset step");
    host_read_only(REG_IRQ_STATUS, "IRQ_STEP after the offset step");
    host_write(REG_IRQ_STATUS, 32'h0000_4000, 4'hF, "clear IRQ_STEP");
  end

  chk.note("back-to-back offset writes merge");
  for (int n = 0; n < 6; n++) begin
    host_write64(REG_OFFSET_LO, {$urandom, $urandom}, "first offset");
    clk_rst.clocks($urandom_range(0, 12));
    host_write64(REG_OFFSET_LO, {$urandom, $urandom}, "second offset");
    host_write(REG_OFFSET_HI, $urandom, 4'h1, "third offset, one byte");
    host_wait_known();
    host_read_time("after merged offset steps");
    host_read_only(REG_OFFSET_LO, "OFFSET_LO");
    host_read_only(REG_OFFSET_HI, "OFFSET_HI");
  end

  chk.note("offset step after a load");
  host_write64(REG_LOAD_LO, 64'h0000_0010_0000_0000, "load");
  host_write64(REG_OFFSET_LO, {$urandom, $urandom}, "offset right after the load");
  host_wait_known();
  host_read_time("after load and offset step");
  host_finish();
endtask

// Signed distance as +n or -n
function automatic string host_rel(int distance);
  return distance < 0 ? $sformatf("-%0d", -distance) : $sformatf("+%0d", distance);
endfunction

// Datagram accesses hold a host transfer off one clock each
task automatic host_dg_waits();
  logic            [11:3] groups      [8];
  int unsigned            next_group;
  apb_result_t            result;
  longint unsigned        setup;
  longint unsigned        placed;
  longint unsigned        strobe_edges[$];
  longint unsigned        path_edges  [$];
  logic            [11:0] strobe_addrs[$];
  host_start();
  groups = '{
      REG_ID[11:3],
      REG_IRQ_STATUS[11:3],
      REG_DELAY[11:3],
      REG_FWD1[11:3],
      REG_FWD3[11:3],
      REG_SYNC0_CYCLE[11:3],
      REG_SYNC1_SHIFT[11:3],
      REG_RX_ARM[11:3]
  };
  next_group = 0;
  host_write(REG_CTRL, 32'h0000_0001, 4'hF, "CTRL");
  host_write(REG_IRQ_ENABLE, 32'h0000_5A5A, 4'hF, "IRQ_ENABLE");
  host_write(REG_DELAY, 32'h1234_5678, 4'hF, "DELAY");
  host_write(REG_FWD1, 32'h0000_0333, 4'hF, "FWD1");
  host_write(REG_FWD2, 32'h0000_0444, 4'hF, "FWD2");
  host_write(REG_FWD3, 32'h0000_0555, 4'hF, "FWD3");
  host_write(REG_SYNC0_CYCLE, 32'h0001_E848, 4'hF, "SYNC0_CYCLE");
  host_write(REG_SYNC0_WIDTH, 32'h0000_03E8, 4'hF, "SYNC0_WIDTH");
  host_write(REG_SYNC1_SHIFT, 32'h0000_0100, 4'hF, "SYNC1_SHIFT");
  host_write(REG_SYNC1_DIV, 32'h0000_0002, 4'hF, "SYNC1_DIV");

  chk.note("open a frame with a port-0 start of frame");
  host_open_frame();

  // First strobe sampled at edge S + first, with S the host setup edge
  for (int first = -3; first <= 1; first++) begin
    for (int k = 0; k <= 6; k++) begin
      longint unsigned expected_done;
      chk.note($sformatf(
               "host read at edge S with %0d datagram reads of new groups from edge S%s",
               k,
               host_rel(
                   first
               )
               ));
      strobe_edges.delete();
      path_edges.delete();
      strobe_addrs.delete();
      clk_rst.drive_point();
      setup = tb_if.cycle + 1 + 4;
      fork
        begin
          clk_rst.before_edge(setup);
          apb.access(1'b0, REG_IRQ_ENABLE, '0, 4'h0, result);
        end
        begin
          if (k > 0) clk_rst.before_edge(longint'(setup) + first);
          for (int n = 0; n < k; n++) begin
            strobe_edges.push_back(tb_if.cycle + 1);
            strobe_addrs.push_back({groups[next_group%8], 3'($urandom)});
            path_edges.push_back(hmodel.dg_read_strobe(strobe_addrs[$], strobe_edges[$]));
            next_group++;
            tb_if.dg_valid = 1'b1;
            tb_if.dg_read  = 1'b1;
            tb_if.dg_write = 1'b0;
            tb_if.dg_addr  = strobe_addrs[$];
            clk_rst.clocks(1);
          end
          tb_if.dg_valid = 1'b0;
          tb_if.dg_read  = 1'b0;
        end
        begin
          int unsigned index;
          index = 0;
          repeat (k + 16) begin
            @(posedge clk);
            if (index < strobe_edges.size() && tb_if.cycle + 1 == strobe_edges[index] + DG_RD_LATENCY) begin
              logic [63:0] group_data;
              group_data = hmodel.peek_group(strobe_addrs[index][11:3], path_edges[index]);
              chk.check(path_edges[index] == strobe_edges[index] + 2, $sformatf(
                        "datagram byte 0x%03h at edge %0d reads a new group",
                        strobe_addrs[index],
                        strobe_edges[index]
                        ));
              chk.check(
                  tb_if.dg_rvalid === 1'b1 &&
                        tb_if.dg_rdata === group_data[8*strobe_addrs[index][2:0]+:8],
                  $sformatf(
                  "datagram byte 0x%03h at edge %0d: rvalid %b data 0x%02h, expected 0x%02h",
                  strobe_addrs[index],
                  tb_if.cycle + 1,
                  tb_if.dg_rvalid,
                  tb_if.dg_rdata,
                  group_data[8*strobe_addrs[index][2:0]+:8]
                  ));
              index++;
            end else begin
              chk.check(tb_if.dg_rvalid === 1'b0, $sformatf(
                        "o_dg_rvalid without a strobe at edge %0d", tb_if.cycle + 1));
            end
          end
          chk.check(index == k, $sformatf("%0d of %0d datagram bytes returned", index, k));
        end
      join

      // The strobes compete in clocks S + first + 1 to S + first + k
      placed = setup;
      if (k > 0 && first + 1 <= 0 && first + k >= 0) placed = longint'(setup) + first + k + 1;
      expected_done = placed + 2;
      host_check_read(result, "host read behind datagram reads");
      chk.check_eq($sformatf("setup edge of the host read (k = %0d)", k), result.setup_edge, setup);
      chk.check_eq($sformatf("completion edge, %0d reads from S%s", k, host_rel(first)),
                   result.done_edge, expected_done);
      clk_rst.clocks(4);
    end
  end
  host_finish();
endtask

// A host load and an offset step arriving near the same clock
task automatic host_collide();
  apb_result_t            result;
  longint unsigned        load_path;
  longint unsigned        offset_path;
  logic            [63:0] load_value;
  logic            [63:0] step;
  logic            [95:0] seen;
  logic            [95:0] load_only;
  int                     first_without;
  int                     last_with;
  int                     distance;
  host_start();
  host_write(REG_IRQ_ENABLE, 32'h0000_4000, 4'hF, "enable IRQ_STEP");
  first_without = 1000;
  last_with = -1000;
  for (int j = -3; j <= 14; j++) begin
    if (j > -3 && j < 3) continue;
    host_wait_known();
    host_write(REG_IRQ_STATUS, 32'h0000_4000, 4'hF, "clear IRQ_STEP");
    load_value = {16'h0, 16'($urandom), $urandom};
    step = 64'(j + 5) << 32;
    chk.note($sformatf("load arrives %0d clocks after an offset step of 0x%016h is written", j, step
             ));
    host_write(REG_LOAD_LO, load_value[31:0], 4'hF, "LOAD_LO");
    if (j < 0) begin
      apb.access(1'b1, REG_LOAD_HI, load_value[63:32], 4'hF, result);
      host_check_write(result, "LOAD_HI");
      load_path = result.done_edge - 1;
      apb.access(1'b1, REG_OFFSET_HI, hmodel.offset[63:32] + (j + 5), 4'hF, result);
      host_check_write(result, "OFFSET_HI alone");
      offset_path = result.done_edge - 1;
    end else begin
      apb.access(1'b1, REG_OFFSET_HI, hmodel.offset[63:32] + (j + 5), 4'hF, result);
      host_check_write(result, "OFFSET_HI alone");
      offset_path = result.done_edge - 1;
      clk_rst.clocks(j - 3);
      apb.access(1'b1, REG_LOAD_HI, load_value[63:32], 4'hF, result);
      host_check_write(result, "LOAD_HI with staged low word");
      load_path = result.done_edge - 1;
    end
    distance = int'(load_path) - int'(offset_path);
    chk.check_eq("load placed at the planned distance", distance, j);
    host_wait_known();

    // Read the time raw and compare with the load alone and with the step
    apb.access(1'b0, REG_SYSTIME_LO, '0, 4'h0, result);
    seen[63:32] = result.rdata;
    load_only = {load_value, 32'h0} + 96'(result.done_edge - 1 - (load_path + 3)) * {64'd1, NOMINAL_FRAC};
    apb.access(1'b0, REG_SYSTIME_HI, '0, 4'h0, result);
    seen[95:64] = result.rdata;
    apb.access(1'b0, REG_SYSTIME_FRAC, '0, 4'h0, result);
    seen[31:0] = result.rdata;
    if (seen == load_only + {step, 32'h0}) begin
      last_with = j;
      chk.check(first_without == 1000, $sformatf(
                "distance %0d: step after the load although distance %0d took the load last",
                j,
                first_without
                ));
    end else if (seen == load_only) begin
      if (first_without == 1000) first_without = j;
    end else begin
      chk.check(1'b0, $sformatf(
                "distance %0d: time 0x%024h is neither 0x%024h nor 0x%024h",
                j,
                seen,
                load_only,
                load_only + {step, 32'h0}
                ));
    end

    // Put the model back on a known time
    host_write64(REG_LOAD_LO, 64'h0000_0002_0000_0000, "known load");
    clk_rst.clocks(4);
    host_read_time("after the known load");
    host_read_only(REG_OFFSET_HI, "OFFSET_HI");
  end
  chk.check(
      last_with >= -3 && first_without <= 14 && first_without > last_with, $sformatf(
      "one switch between step-then-load and load-then-step (%0d, %0d)", last_with, first_without));
  chk.check(last_with <= 1 + SEQ_BUDGET, "offset step lands within the sequencer budget");
  chk.note($sformatf(
           "a load written up to %0d clocks after the offset also received the step", last_with));
  host_finish();
endtask

// One datagram write byte, then an idle clock
task automatic host_dg_write(logic [11:0] addr, logic [7:0] data);
  clk_rst.drive_point();
  tb_if.dg_valid = 1'b1;
  tb_if.dg_read  = 1'b0;
  tb_if.dg_write = 1'b1;
  tb_if.dg_addr  = addr;
  tb_if.dg_wdata = data;
  hmodel.dg_write_strobe(addr, data, tb_if.cycle + 1);
  clk_rst.clocks(1);
  tb_if.dg_valid = 1'b0;
  tb_if.dg_write = 1'b0;
  clk_rst.clocks(1);
endtask

task automatic host_dg_frame_end();
  clk_rst.drive_point();
  tb_if.dg_frame_end = 1'b1;
  tb_if.dg_frame_ok  = 1'b1;
  hmodel.dg_frame_end(1'b1, tb_if.cycle + 1);
  clk_rst.clocks(1);
  tb_if.dg_frame_end = 1'b0;
  tb_if.dg_frame_ok  = 1'b0;
endtask

// Completion edge of a host write set up at F + shift against a commit
// competing in clock F + 1, and a second one in F + 2 when two_commits is set.
// This is the table of section Datagram commits and host writes.
function automatic longint unsigned host_commit_done(longint unsigned frame_end, int shift,
                                                     bit two_commits, bit offset_write);
  case (shift)
    -1: return frame_end + 1;
    0: return frame_end + 2;
    1: return frame_end + (two_commits ? 5 : 4);
    2: return frame_end + (two_commits ? 5 : 4);
    default: return longint'(frame_end) + shift + 2;
  endcase
endfunction

// A host write with its setup phase sampled at edge F + shift and a good
// frame end sampled at edge F
task automatic host_commit_case(logic [11:0] addr, logic [31:0] value, int shift,
                                output longint unsigned frame_end, output apb_result_t result);
  clk_rst.drive_point();
  frame_end = tb_if.cycle + 1 + 6;
  fork
    begin
      clk_rst.before_edge(longint'(frame_end) + shift);
      apb.access(1'b1, addr, value, 4'hF, result);
    end
    begin
      clk_rst.before_edge(frame_end);
      host_dg_frame_end();
    end
  join
  chk.check_eq($sformatf("host setup edge against the frame end at %0d", frame_end),
               result.setup_edge, longint'(frame_end) + shift);
  host_check_write(result, $sformatf("host write of 0x%03h at F%s", addr, host_rel(shift)));
endtask

// Datagram commits meeting host writes on the register path
task automatic host_dg_commit();
  apb_result_t            result;
  longint unsigned        frame_end;
  logic            [31:0] dg_value;
  logic            [31:0] host_value;
  logic            [31:0] seen;
  logic            [63:0] dg_offset;
  logic            [63:0] host_offset;
  logic            [63:0] expected_offset;
  longint unsigned        arm_edge;
  longint                 expected_done;
  host_start();

  // DELAY commit alone
  for (int shift = -3; shift <= 3; shift++) begin
    chk.note(
        $sformatf(
        "DELAY commit of a frame end at F and a host DELAY write set up at F%s", host_rel(shift)));
    host_open_frame();
    dg_value   = $urandom;
    host_value = ~dg_value;
    for (int b = 0; b < 4; b++) host_dg_write(REG_DELAY + 12'(b), dg_value[8*b+:8]);
    host_commit_case(REG_DELAY, host_value, shift, frame_end, result);
    chk.check_eq($sformatf("host DELAY write at F%s completes", host_rel(shift)), result.done_edge,
                 host_commit_done(frame_end, shift, 1'b0, 1'b0));
    clk_rst.clocks(4);
    host_read(REG_DELAY, seen, $sformatf("DELAY after a host write at F%s", host_rel(shift)));
    chk.check_eq(
        $sformatf(
        "DELAY keeps the %s value (host at F%s)", shift <= 0 ? "datagram" : "host", host_rel(shift)
        ), seen, shift <= 0 ? dg_value : host_value);
    clk_rst.clocks(SEQ_BUDGET + 4);
  end

  // OFFSET commit alone
  for (int shift = -3; shift <= 3; shift++) begin
    chk.note($sformatf(
             "OFFSET commit of a frame end at F and a host OFFSET_HI write set up at F%s",
             host_rel(
                 shift
             )
             ));
    host_open_frame();
    dg_offset  = {16'h0, 16'($urandom), $urandom};
    host_value = dg_offset[63:32] ^ 32'h0000_0013;
    for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), dg_offset[8*b+:8]);
    host_commit_case(REG_OFFSET_HI, host_value, shift, frame_end, result);
    chk.check_eq($sformatf("host OFFSET_HI write at F%s completes", host_rel(shift)),
                 result.done_edge, host_commit_done(frame_end, shift, 1'b0, 1'b1));
    host_wait_known();
    expected_offset = shift <= 0 ? dg_offset : {host_value, dg_offset[31:0]};
    host_read(REG_OFFSET_LO, seen, "OFFSET_LO");
    chk.check_eq($sformatf("OFFSET_LO with a host write at F%s", host_rel(shift)), seen,
                 expected_offset[31:0]);
    host_read(REG_OFFSET_HI, seen, "OFFSET_HI");
    chk.check_eq($sformatf("OFFSET_HI with a host write at F%s", host_rel(shift)), seen,
                 expected_offset[63:32]);
    host_read_time($sformatf("time after both offset writes (host at F%s)", host_rel(shift)));
    clk_rst.clocks(SEQ_BUDGET);
  end

  // DELAY and OFFSET committed by one frame end
  for (int target = 0; target <= 1; target++) begin
    for (int shift = -1; shift <= 2; shift++) begin
      chk.note($sformatf(
               "DELAY and OFFSET commits of a frame end at F and a host %s write set up at F%s",
               target == 0 ? "DELAY" : "OFFSET_HI",
               host_rel(
                   shift
               )
               ));
      host_open_frame();
      dg_value   = $urandom;
      dg_offset  = {16'h0, 16'($urandom), $urandom};
      host_value = target == 0 ? ~dg_value : dg_offset[63:32] ^ 32'h0000_0025;
      for (int b = 0; b < 4; b++) host_dg_write(REG_DELAY + 12'(b), dg_value[8*b+:8]);
      for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), dg_offset[8*b+:8]);
      host_commit_case(target == 0 ? REG_DELAY : REG_OFFSET_HI, host_value, shift, frame_end,
                       result);
      chk.check_eq($sformatf(
                   "host %s write at F%s behind two commits completes",
                   target == 0 ? "DELAY" : "OFFSET_HI",
                   host_rel(
                       shift
                   )
                   ), result.done_edge, host_commit_done(frame_end, shift, 1'b1, target == 1));
      host_wait_known();
      if (target == 0) begin
        expected_offset = dg_offset;
        host_read(REG_DELAY, seen, "DELAY");
        chk.check_eq($sformatf("DELAY with two commits and a host write at F%s", host_rel(shift)),
                     seen, shift <= 0 ? dg_value : host_value);
      end else begin
        expected_offset = shift <= 0 ? dg_offset : {host_value, dg_offset[31:0]};
        host_read(REG_DELAY, seen, "DELAY");
        chk.check_eq("DELAY from the commit", seen, dg_value);
      end
      host_read(REG_OFFSET_LO, seen, "OFFSET_LO");
      chk.check_eq($sformatf("OFFSET_LO with two commits, host at F%s", host_rel(shift)), seen,
                   expected_offset[31:0]);
      host_read(REG_OFFSET_HI, seen, "OFFSET_HI");
      chk.check_eq($sformatf("OFFSET_HI with two commits, host at F%s", host_rel(shift)), seen,
                   expected_offset[63:32]);
      host_read_time("time after the offset commits");
      clk_rst.clocks(SEQ_BUDGET);
    end
  end

  chk.note("datagram OFFSET commit between the host's low and high writes");
  host_offset = {$urandom, $urandom};
  dg_offset   = {$urandom, $urandom};
  host_write(REG_OFFSET_LO, host_offset[31:0], 4'hF, "host OFFSET_LO staged");
  host_open_frame();
  for (int b = 0; b < 8; b++) host_dg_write(REG_OFFSET_LO + 12'(b), dg_offset[8*b+:8]);
  host_dg_frame_end();
  host_wait_known();
  host_read_only(REG_OFFSET_LO, "OFFSET_LO from the commit");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI from the commit");
  host_read_time("time after the datagram offset step");
  host_write(REG_OFFSET_HI, host_offset[63:32], 4'hF, "host OFFSET_HI");
  host_read_only(REG_OFFSET_LO, "OFFSET_LO from the host pair");
  host_read_only(REG_OFFSET_HI, "OFFSET_HI from the host pair");
  host_wait_known();
  host_read_time("time after both offset steps");
  clk_rst.clocks(SEQ_BUDGET);

  chk.note("datagram writes of host interface registers are ignored");
  host_write(REG_CTRL, 32'h0000_0002, 4'hF, "CTRL");
  host_write(REG_IRQ_ENABLE, 32'h0000_4040, 4'hF, "IRQ_ENABLE");
  host_write64(REG_LOAD_LO, 64'h0000_0000_0000_1000, "load for IRQ_STEP");
  host_open_frame();
  host_dg_write(REG_CTRL, 8'h01);
  host_dg_write(REG_IRQ_ENABLE, 8'h00);
  host_dg_write(REG_IRQ_ENABLE + 12'h1, 8'h00);
  host_dg_write(REG_IRQ_STATUS + 12'h1, 8'h40);
  host_dg_write(REG_ID, 8'h00);
  clk_rst.clocks(8);
  host_dg_frame_end();
  clk_rst.clocks(4);
  host_read_only(REG_CTRL, "CTRL after datagram writes");
  host_read_only(REG_IRQ_ENABLE, "IRQ_ENABLE after datagram writes");
  host_read_only(REG_IRQ_STATUS, "IRQ_STATUS after datagram writes");
  host_read_only(REG_DG_IGNORED, "DG_IGNORED counts the bytes");
  host_read_only(REG_DG_STATUS, "DG_STATUS IGNORED");
  host_write(REG_DG_IGNORED, 32'h0, 4'h1, "clear DG_IGNORED");
  host_write(REG_DG_STATUS, 32'h80, 4'h1, "clear IGNORED");
  host_read_only(REG_DG_IGNORED, "DG_IGNORED cleared");
  host_read_only(REG_DG_STATUS, "DG_STATUS cleared");
  clk_rst.clocks(SEQ_BUDGET);

  // Datagram arm at edge A and a host arm set up around it
  for (int shift = -1; shift <= 2; shift++) begin
    chk.note($sformatf("datagram arm at A and a host RX_ARM write set up at A%s", host_rel(shift)));
    host_open_frame();
    clk_rst.drive_point();
    arm_edge = tb_if.cycle + 1 + 4;
    fork
      begin
        clk_rst.before_edge(longint'(arm_edge) + shift);
        apb.access(1'b1, REG_RX_ARM, 32'h0000_0001, 4'hF, result);
      end
      begin
        clk_rst.before_edge(arm_edge);
        host_dg_write(REG_RX_ARM, 8'h01);
      end
    join
    chk.check_eq("host arm setup edge", result.setup_edge, longint'(arm_edge) + shift);
    host_check_write(result, $sformatf("host RX_ARM write at A%s", host_rel(shift)));
    expected_done = shift <= 0 ? longint'(arm_edge) + shift + 2 : longint'(arm_edge) + 4;
    chk.check_eq($sformatf("host RX_ARM write at A%s completes", host_rel(shift)), result.done_edge,
                 expected_done);
    clk_rst.clocks(8);
    host_read(REG_RX_ARM, seen, $sformatf("RX_ARM after the arms (host at A%s)", host_rel(shift)));
    chk.check_eq($sformatf("RX_ARM PENDING and ARMED, host at A%s", host_rel(shift)), seen[1:0], {
                 shift >= 1, NUM_PORTS > 1});
    host_dg_frame_end();
    clk_rst.clocks(SEQ_BUDGET + 4);

    // Close the measurement and any pending host arm
    for (int frame = 0; frame < 2; frame++) begin
      host_open_frame();
      host_dg_frame_end();
      clk_rst.clocks(SEQ_BUDGET + 4);
    end
    host_read(REG_RX_ARM, seen, "RX_ARM idle again");
  end
  host_finish();
endtask

// A transfer whose setup phase falls in a reset clock: reset is held for
// reset_clocks and the setup phase is sampled setup_before_release clocks
// before the first edge that samples reset released
task automatic host_setup_in_reset(bit write, logic [11:0] addr, logic [31:0] data,
                                   int unsigned setup_before_release, int unsigned reset_clocks,
                                   string what);
  apb_result_t     result;
  longint unsigned first_edge;
  clk_rst.drive_point();
  host_irq_check_en = 1'b0;
  tb_if.rst_n = 1'b0;
  fork
    begin
      clk_rst.clocks(reset_clocks - setup_before_release);
      apb.access(write, addr, data, 4'hF, result);
    end
    begin
      clk_rst.clocks(reset_clocks);
      tb_if.rst_n = 1'b1;
      first_edge  = tb_if.cycle + 1;
      hmodel.reset(first_edge);
    end
  join
  host_irq_check_en = 1'b1;
  chk.check_eq({what, ": setup edge"}, result.setup_edge, first_edge - setup_before_release);
  chk.check(result.completed, {what, ": transfer completed after reset"});
  chk.check_eq({what, ": completion two clocks after reset"}, result.done_edge, first_edge + 2);
  host_no_waits = 1'b0;
  if (write) host_check_write(result, what);
  else host_check_read(result, what);
  host_no_waits = 1'b1;
endtask

// Setup phases in reset clocks: the first, a middle and the last one
task automatic host_reset_setup();
  host_start();
  host_write(REG_IRQ_ENABLE, 32'h0000_0001, 4'hF, "IRQ_ENABLE before reset");
  for (int k = 1; k <= 5; k++) begin
    chk.note($sformatf("setup phase %0d clocks before reset is released, 5 reset clocks", k));
    host_setup_in_reset(1'b1, REG_IRQ_ENABLE, 32'h0000_0100 | 32'(k), k, 5, $sformatf(
                        "IRQ_ENABLE write set up %0d clocks before release", k));
    host_read_only(REG_IRQ_ENABLE, "write taken up after reset");
    host_setup_in_reset(1'b0, REG_SYSTIME_LO, 32'h0, k, 5, $sformatf(
                        "SYSTIME_LO read set up %0d clocks before release", k));
    host_read_only(REG_SYSTIME_FRAC, "fraction of the read taken up after reset");
    host_read_only(REG_SYSTIME_HI, "high word of the read taken up after reset");
    host_write(REG_LOAD_LO, 32'h0000_3000 + 32'(k), 4'hF, "LOAD_LO");
    host_setup_in_reset(1'b1, REG_LOAD_HI, 32'h0000_0002, k, 5, $sformatf(
                        "LOAD_HI write set up %0d clocks before release", k));
    clk_rst.clocks(3);
    host_read_time("time after a load taken up after reset");
  end
  chk.note("setup in a one-clock reset");
  host_setup_in_reset(1'b1, REG_CTRL, 32'h0000_0001, 1, 1, "CTRL write in a one-clock reset");
  host_read_only(REG_CTRL, "CTRL after a one-clock reset");
  host_finish();
endtask

// A byte strobe in the clock of a good frame end, then idle
task automatic host_dg_end_with_byte(logic [11:0] addr, bit rd, bit wr, logic [7:0] data);
  longint unsigned n;
  clk_rst.drive_point();
  n = tb_if.cycle + 1;
  tb_if.dg_valid = 1'b1;
  tb_if.dg_read = rd;
  tb_if.dg_write = wr;
  tb_if.dg_addr = addr;
  tb_if.dg_wdata = data;
  tb_if.dg_frame_end = 1'b1;
  tb_if.dg_frame_ok = 1'b1;
  if (rd) void'(hmodel.dg_read_strobe(addr, n));
  if (wr) hmodel.dg_write_strobe(addr, data, n);
  hmodel.dg_frame_end(1'b1, n);
  clk_rst.clocks(1);
  tb_if.dg_valid = 1'b0;
  tb_if.dg_read = 1'b0;
  tb_if.dg_write = 1'b0;
  tb_if.dg_frame_end = 1'b0;
  tb_if.dg_frame_ok = 1'b0;
endtask

// Byte strobes in the clock of the frame end against host writes of DELAY
task automatic host_end_byte();
  apb_result_t     result;
  longint unsigned frame_end;
  logic     [31:0] dg_value;
  logic     [31:0] host_value;
  logic     [31:0] seen;
  logic     [11:0] byte_addr;
  bit              byte_rd;
  bit              byte_wr;
  host_start();
  for (int kind = 0; kind < 4; kind++) begin
    for (int shift = -1; shift <= 3; shift++) begin
      host_open_frame();
      dg_value   = $urandom;
      host_value = ~dg_value;
      for (int b = 0; b < 3; b++) host_dg_write(REG_DELAY + 12'(b), dg_value[8*b+:8]);
      case (kind)
        0: begin
          byte_addr = REG_DELAY + 12'd3;
          byte_rd   = 1'b0;
          byte_wr   = 1'b1;
        end
        1: begin
          host_dg_write(REG_DELAY + 12'd3, dg_value[31:24]);
          byte_addr = REG_FWD1 + 12'(shift & 3);
          byte_rd   = 1'b1;
          byte_wr   = 1'b0;
        end
        2: begin
          host_dg_write(REG_DELAY + 12'd3, dg_value[31:24]);
          byte_addr = REG_RX_ARM;
          byte_rd   = 1'b1;
          byte_wr   = 1'b1;
        end
        default: begin
          host_dg_write(REG_DELAY + 12'd3, dg_value[31:24]);
          byte_addr = REG_SYSTIME_LO + 12'd5;
          byte_rd   = 1'b1;
          byte_wr   = 1'b0;
        end
      endcase
      chk.note($sformatf("frame end at F with a byte of 0x%03h (read %0d write %0d), host DELAY write at F%s",
                         byte_addr, byte_rd, byte_wr, host_rel(shift)));
      clk_rst.drive_point();
      frame_end = tb_if.cycle + 1 + 6;
      fork
        begin
          clk_rst.before_edge(longint'(frame_end) + shift);
          apb.access(1'b1, REG_DELAY, host_value, 4'hF, result);
        end
        begin
          clk_rst.before_edge(frame_end);
          if (kind == 0) host_dg_end_with_byte(byte_addr, byte_rd, byte_wr, dg_value[31:24]);
          else host_dg_end_with_byte(byte_addr, byte_rd, byte_wr, 8'h01);
        end
      join
      chk.check_eq($sformatf("host setup edge against the frame end at %0d", frame_end),
                   result.setup_edge, longint'(frame_end) + shift);
      host_check_write(result, $sformatf("host DELAY write at F%s", host_rel(shift)));
      clk_rst.clocks(4);
      host_read(REG_DELAY, seen, $sformatf("DELAY after a host write at F%s", host_rel(shift)));
      clk_rst.clocks(SEQ_BUDGET + 4);
      host_read_only(REG_RX_ARM, "RX_ARM after the frame");
    end
  end
  host_finish();
endtask

// IRQ_RX_DONE in its exact clock, seen on o_irq with only that source
// enabled: a host arm and a datagram arm, each closed by the next frame
task automatic host_rx_done();
  logic [31:0] seen;
  host_start();
  host_write(REG_IRQ_ENABLE, 32'(1) << IRQ_RX_DONE, 4'hF, "enable IRQ_RX_DONE");
  for (int round = 0; round < 4; round++) begin
    bit datagram_arm;
    datagram_arm = round % 2 == 1;
    chk.note($sformatf("round %0d: %s arm", round, datagram_arm ? "datagram" : "host"));
    if (!datagram_arm) host_write(REG_RX_ARM, 32'h1, 4'hF, "host arm");
    host_open_frame();
    if (datagram_arm) host_dg_write(REG_RX_ARM, 8'h01);
    clk_rst.clocks(8);
    host_read(REG_RX_ARM, seen, "RX_ARM in the measured frame");
    host_read(REG_IRQ_STATUS, seen, "IRQ_STATUS in the measured frame");
    host_dg_frame_end();
    clk_rst.clocks(SEQ_BUDGET + 4);

    // The next start of frame closes ports that never capture
    host_open_frame();
    host_read(REG_IRQ_STATUS, seen, "IRQ_STATUS after the closing frame");
    host_read(REG_RX_ARM, seen, "RX_ARM after the closing frame");
    host_write(REG_IRQ_STATUS, 32'(1) << IRQ_RX_DONE, 4'hF, "clear IRQ_RX_DONE");
    host_dg_frame_end();
    clk_rst.clocks(SEQ_BUDGET + 4);
  end
  host_finish();
endtask

task automatic run_host_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "host_id": host_id();
    "host_reset_values": host_reset_values();
    "host_map": host_map();
    "host_strobes": host_strobes();
    "host_snapshot": host_snapshot();
    "host_write64": host_write64_rules();
    "host_step": host_step();
    "host_zero_step": host_zero_step();
    "host_irq": host_irq();
    "host_reset": host_reset();
    "host_first_clock": host_first_clock();
    "host_random": host_random();
    "host_dg_commit": host_dg_commit();
    "host_collide": host_collide();
    "host_random_dg": host_random_dg();
    "host_offset_step": host_offset_step();
    "host_dg_waits": host_dg_waits();
    "host_reset_setup": host_reset_setup();
    "host_end_byte": host_end_byte();
    "host_rx_done": host_rx_done();
    default: found = 1'b0;
  endcase
endtask
