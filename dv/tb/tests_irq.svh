// Otley-DC interrupt tests

int unsigned irq_sources_checked;
bit          irq_watch_on = 1'b0;
int unsigned irq_changes_seen;

// o_irq is a register: out of reset it changes only at a rising clock edge,
// never with an input driven in the low phase
always @(tb_if.irq) begin
  if (irq_watch_on && tb_if.rst_n === 1'b1 && rst_n_prev === 1'b1) begin
    irq_changes_seen++;
    chk.check(clk === 1'b1, $sformatf("o_irq changed at time %0t, away from a rising edge", $time));
  end
end

// Outputs of a removed feature stay low in every clock
always @(posedge clk) begin
  if (irq_watch_on) begin
    if (!SYNC1_EN)
      chk.check({tb_if.sync1, tb_if.sync1_fine} === 5'b0, $sformatf(
                "SYNC1 output and code low without SYNC1 in clock %0d", tb_if.cycle + 1));
    if (!FINE_EN)
      chk.check({tb_if.sync0_fine, tb_if.sync1_fine} === 8'b0, $sformatf(
                "fine codes low without fine codes in clock %0d", tb_if.cycle + 1));
  end
end

// Raw register access for the interrupt test, which keeps no register model
task automatic irq_write(logic [11:0] addr, logic [31:0] data, output longint unsigned path);
  logic err;
  apb.write(addr, data, 4'hF, err);
  chk.check(err === 1'b0, $sformatf("write 0x%03h accepted", addr));
  path = apb.last.done_edge - 1;
endtask

task automatic irq_write_only(logic [11:0] addr, logic [31:0] data);
  longint unsigned path;
  irq_write(addr, data, path);
endtask

task automatic irq_read(logic [11:0] addr, output logic [31:0] data);
  logic err;
  apb.read(addr, data, err);
  chk.check(err === 1'b0, $sformatf("read 0x%03h accepted", addr));
endtask

// o_irq in clock x, sampled in its low phase
task automatic irq_expect(longint unsigned x, logic expected, string what);
  clk_rst.before_edge(x);
  chk.check(tb_if.irq === expected, $sformatf(
            "%s: o_irq in clock %0d is %b, expected %b", what, x, tb_if.irq, expected));
endtask

// Start a source from a clean state: nothing enabled, nothing pending
task automatic irq_quiet();
  logic [31:0] data;
  irq_write_only(REG_IRQ_ENABLE, 32'h0);
  irq_write_only(REG_IRQ_STATUS, (32'(1) << NUM_IRQ) - 1);
  irq_read(REG_IRQ_STATUS, data);
  chk.check_eq("IRQ_STATUS clear before the next source", data, 32'h0);
endtask

// After the stimulus of one source: the bit is set while masked, o_irq
// follows the enable two clocks after its write, and a clear drops both
task automatic irq_check_source(int source, bit expect_set, string what,
                                logic [NUM_IRQ-1:0] also = '0);
  logic [31:0] data;
  longint unsigned path;
  irq_sources_checked++;
  irq_read(REG_IRQ_STATUS, data);
  chk.note($sformatf("%s: IRQ_STATUS 0x%04h", what, data));
  chk.check_eq($sformatf("%s: status bit %0d", what, source), data[source], expect_set);
  chk.check_eq($sformatf("%s: no other source raised", what),
               data & ~(32'(also) | (32'(1) << source)), 32'h0);
  chk.check_eq($sformatf("%s: no bit above the sources", what), data >> NUM_IRQ, 32'h0);
  chk.check_eq($sformatf("%s: o_irq masked", what), tb_if.irq, 1'b0);
  irq_write(REG_IRQ_ENABLE, 32'(1) << source, path);
  irq_expect(path + 2, expect_set, {what, " enabled"});
  irq_write(REG_IRQ_STATUS, 32'(1) << source, path);
  irq_expect(path + 2, 1'b0, {what, " cleared"});
  irq_read(REG_IRQ_STATUS, data);
  chk.check_eq($sformatf("%s: status bit %0d after the clear", what, source), data[source], 1'b0);
  irq_write_only(REG_IRQ_ENABLE, 32'h0);
endtask

// System time in whole ns at a coming edge, from a read of the time now
task automatic irq_time_at(longint unsigned e, output logic [63:0] ns);
  logic [31:0] low;
  logic [31:0] high;
  longint unsigned path;
  irq_read(REG_SYSTIME_LO, low);
  path = apb.last.done_edge - 1;
  irq_read(REG_SYSTIME_HI, high);
  ns = {high, low} + 64'(((e - path) * 15) / 8);
endtask

// One frame with a 4-byte reference write whose difference is about
// ahead_ns ahead of this node, and a good end
task automatic irq_reference_frame(int ahead_ns);
  longint unsigned sof;
  logic [63:0] now;
  logic [31:0] written;
  sof = tb_if.cycle + 60;
  irq_time_at(sof, now);
  written = 32'(now - 64'(6) - 64'(ahead_ns));
  latch_put_sof(0, sof, 4'd8);
  for (int i = 0; i < 4; i++)
    latch_put_byte(sof + 42 + i, REG_SYSTIME_LO + 12'(i), 1'b0, 1'b1, written[8*i+:8]);
  latch_put_end(sof + 90, 1'b1);
  while (latch_fstim.size() != 0) clk_rst.clocks(1);
  clk_rst.clocks(60);
endtask

task automatic irq_sync_start(logic [31:0] ctrl, int ahead_ns, logic [31:0] cycle);
  logic [63:0] now;
  irq_time_at(tb_if.cycle + 40, now);
  irq_write_only(REG_SYNC0_START_LO, 32'(now + 64'(ahead_ns)));
  irq_write_only(REG_SYNC0_START_HI, 32'((now + 64'(ahead_ns)) >> 32));
  irq_write_only(REG_SYNC0_CYCLE, cycle);
  irq_write_only(REG_SYNC0_WIDTH, 32'd200);
  irq_write_only(REG_SYNC1_SHIFT, 32'd300);
  irq_write_only(REG_SYNC1_DIV, 32'd1);
  irq_write_only(REG_SYNC_CTRL, ctrl);
endtask

// Every interrupt source raised, masked and cleared at the top level
task automatic irq_all();
  logic [31:0] data;
  longint unsigned path;
  longint unsigned e;
  latch_begin();
  host_irq_check_en = 1'b0;
  latch_frames_on = 1'b1;
  irq_sources_checked = 0;
  irq_changes_seen = 0;
  irq_watch_on = 1'b1;

  chk.note("IRQ_STEP, o_irq two clocks after the strobe clock");
  irq_quiet();
  irq_write_only(REG_IRQ_ENABLE, 32'(1) << IRQ_STEP);
  irq_write_only(REG_STEP_LO, 32'd100);
  irq_write(REG_STEP_HI, 32'd0, path);
  irq_expect(path + 4, 1'b0, "step, one clock after the strobe");
  irq_expect(path + 5, 1'b1, "step, two clocks after the strobe");
  irq_write_only(REG_IRQ_ENABLE, 32'h0);
  irq_check_source(IRQ_STEP, 1'b1, "IRQ_STEP");

  chk.note("IRQ_LATCH0 and IRQ_LATCH1, o_irq three clocks after the result");
  for (int n = 0; n < MAX_LATCH; n++) begin
    irq_quiet();
    irq_write_only(REG_LATCH_CTRL, 32'h0000_0300);
    irq_write_only(REG_IRQ_ENABLE, 32'(1) << (IRQ_LATCH0 + n));
    e = tb_if.cycle + 8;
    void'(latch_pins.toggle_at(n, e, 4'($urandom)));
    if (n < NUM_LATCH) begin
      irq_expect(e + 6, 1'b0, $sformatf("LATCH%0d edge, before", n));
      irq_expect(e + 7, 1'b1, $sformatf("LATCH%0d edge, result plus three clocks", n));
    end
    clk_rst.clocks(12);
    irq_write_only(REG_IRQ_ENABLE, 32'h0);
    irq_check_source(IRQ_LATCH0 + n, n < NUM_LATCH, $sformatf("IRQ_LATCH%0d", n));
  end

  chk.note("IRQ_LATCH_OVERRUN, o_irq two clocks after the dropped edge's clock");
  irq_quiet();
  irq_write_only(REG_LATCH_CTRL, 32'h0000_0003);
  irq_write_only(REG_IRQ_ENABLE, 32'(1) << IRQ_LATCH_OVERRUN);
  e = tb_if.cycle + 8;
  void'(latch_pins.toggle_at(0, e, 4'($urandom)));
  void'(latch_pins.toggle_at(0, e + 1, 4'($urandom)));
  void'(latch_pins.toggle_at(0, e + 2, 4'($urandom)));
  if (NUM_LATCH != 0) begin
    irq_expect(e + 4, 1'b0, "overrun, before");
    irq_expect(e + 5, 1'b1, "overrun, two clocks after the event");
  end
  clk_rst.clocks(12);
  irq_write_only(REG_IRQ_ENABLE, 32'h0);
  irq_check_source(IRQ_LATCH_OVERRUN, NUM_LATCH != 0, "IRQ_LATCH_OVERRUN", 15'(1) << IRQ_LATCH0);
  irq_write_only(REG_LATCH_CTRL, 32'h0);
  irq_write_only(REG_LATCH_STATUS, 32'hFF);

  chk.note("IRQ_SYNC0 and IRQ_SYNC1 from cyclic pulses");
  irq_quiet();
  irq_sync_start(32'h3, 4000, 32'd2000);
  clk_rst.clocks(4000);
  irq_write_only(REG_SYNC_CTRL, 32'h0);
  clk_rst.clocks(4);
  irq_check_source(IRQ_SYNC0, 1'b1, "IRQ_SYNC0", 15'(1) << IRQ_SYNC1);
  irq_check_source(IRQ_SYNC1, SYNC1_EN, "IRQ_SYNC1");

  chk.note("IRQ_SYNC_ERR from a late start");
  irq_quiet();
  irq_sync_start(32'h1, -1000, 32'd2000);
  clk_rst.clocks(SEQ_BUDGET + 8);
  irq_read(REG_SYNC_STATUS, data);
  chk.check_eq("SYNC_STATUS START_LATE", data[8], 1'b1);
  irq_check_source(IRQ_SYNC_ERR, 1'b1, "IRQ_SYNC_ERR");
  irq_write_only(REG_SYNC_STATUS, 32'h3F00);

  chk.note("IRQ_SYNC_OVERRUN from an unacknowledged pulse");
  irq_quiet();
  irq_sync_start(32'h9, 2000, 32'd1000);
  clk_rst.clocks(2500);
  irq_write_only(REG_SYNC_CTRL, 32'h0);
  irq_read(REG_SYNC_STATUS, data);
  chk.check_eq("SYNC_STATUS OVERRUN0", data[12], 1'b1);
  irq_check_source(IRQ_SYNC_OVERRUN, 1'b1, "IRQ_SYNC_OVERRUN", 15'(1) << IRQ_SYNC0);
  irq_write_only(REG_SYNC_STATUS, 32'h3F00);

  chk.note("IRQ_DG_ERR from a bad frame");
  irq_quiet();
  e = tb_if.cycle + 10;
  latch_put_sof(0, e, 4'd3);
  latch_put_end(e + 50, 1'b0);
  while (latch_fstim.size() != 0) clk_rst.clocks(1);
  clk_rst.clocks(60);
  irq_check_source(IRQ_DG_ERR, 1'b1, "IRQ_DG_ERR");
  irq_write_only(REG_DG_STATUS, 32'hFF);

  chk.note("IRQ_RX_DONE from a host-armed measurement");
  irq_quiet();
  irq_write_only(REG_RX_ARM, 32'h1);
  e = tb_if.cycle + 10;
  latch_put_sof(0, e, 4'd5);
  for (int k = 1; k < MAX_PORTS; k++) latch_put_sof(k, e + 4 + longint'(k), 4'($urandom));
  latch_put_end(e + 50, 1'b1);
  while (latch_fstim.size() != 0) clk_rst.clocks(1);
  clk_rst.clocks(60);
  irq_check_source(IRQ_RX_DONE, 1'b1, "IRQ_RX_DONE");

  chk.note("IRQ_TIME_DIFF from a reference write, servo off");
  irq_quiet();
  irq_reference_frame(0);
  irq_check_source(IRQ_TIME_DIFF, 1'b1, "IRQ_TIME_DIFF");

  chk.note("IRQ_LOCK from the lock into track");
  irq_write_only(REG_LOCK_COUNT, 32'd1);
  irq_write_only(REG_LOCK_THRESH, 32'hFFFF);
  irq_write_only(REG_UNLOCK_THRESH, 32'hFF_FFFF);
  irq_write_only(REG_CTRL, 32'h1);
  irq_quiet();
  irq_reference_frame(0);
  irq_read(REG_SERVO_STATUS, data);
  chk.check_eq("SERVO_STATUS acquire after the first difference", data[1:0], 2'd1);
  irq_reference_frame(0);
  irq_read(REG_SERVO_STATUS, data);
  chk.check_eq("SERVO_STATUS track after the second difference", data[1:0], 2'd2);
  irq_check_source(IRQ_LOCK, 1'b1, "IRQ_LOCK", 15'(1) << IRQ_TIME_DIFF);

  chk.note("IRQ_REF_LOST when no difference arrives");
  irq_write_only(REG_REF_TIMEOUT, 32'd300);
  irq_reference_frame(0);
  irq_quiet();
  clk_rst.clocks(400);
  irq_read(REG_SERVO_STATUS, data);
  chk.check_eq("SERVO_STATUS after the lost reference", {data[6], data[1:0]}, {
               1'b1, HOLDOVER_EN ? 2'd3 : 2'd0});
  irq_check_source(IRQ_REF_LOST, 1'b1, "IRQ_REF_LOST", 15'(1) << IRQ_LOCK);
  irq_write_only(REG_REF_TIMEOUT, 32'h0010_0000);

  chk.note("IRQ_PHASE_ALARM and IRQ_FREQ_ALARM from one update");
  irq_write_only(REG_PHASE_ALARM, 32'h0);
  irq_write_only(REG_FREQ_ALARM, 32'h0);
  irq_quiet();
  irq_reference_frame(4);
  irq_read(REG_SERVO_STATUS, data);
  chk.check_eq("SERVO_STATUS PHASE and FREQ", data[5:4], 2'b11);
  irq_check_source(IRQ_PHASE_ALARM, 1'b1, "IRQ_PHASE_ALARM",
                   (15'(1) << IRQ_TIME_DIFF) | (15'(1) << IRQ_FREQ_ALARM));
  irq_check_source(IRQ_FREQ_ALARM, 1'b1, "IRQ_FREQ_ALARM", 15'(1) << IRQ_TIME_DIFF);

  chk.note("IRQ_SPEED from a port-0 speed change, o_irq three clocks after its start of frame");
  irq_quiet();
  irq_write_only(REG_IRQ_ENABLE, 32'(1) << IRQ_SPEED);
  e = tb_if.cycle + 10;
  tb_if.sof_gbe = 4'b0001;
  latch_put_sof(0, e, 4'd9);
  latch_put_end(e + 60, 1'b1);
  irq_expect(e + 2, 1'b0, "speed change, two clocks after the start of frame");
  irq_expect(e + 3, GBE_EN, "speed change, three clocks after the start of frame");
  while (latch_fstim.size() != 0) clk_rst.clocks(1);
  clk_rst.clocks(60);
  tb_if.sof_gbe = '0;
  irq_write_only(REG_IRQ_ENABLE, 32'h0);
  irq_check_source(IRQ_SPEED, GBE_EN, "IRQ_SPEED");

  chk.note("IRQ_LINK from a port-0 link change, o_irq three clocks after its clock");
  irq_quiet();
  irq_write_only(REG_IRQ_ENABLE, 32'(1) << IRQ_LINK);
  e = tb_if.cycle + 10;
  clk_rst.before_edge(e);
  tb_if.link[0] = 1'b0;
  irq_expect(e + 2, 1'b0, "link change, two clocks after its clock");
  irq_expect(e + 3, RING_EN, "link change, three clocks after its clock");
  clk_rst.clocks(4);
  tb_if.link[0] = 1'b1;
  clk_rst.clocks(4);
  irq_write_only(REG_IRQ_ENABLE, 32'h0);
  irq_write_only(REG_LINK, 32'h0000_0F00);
  irq_check_source(IRQ_LINK, RING_EN, "IRQ_LINK");

  chk.note("IRQ_PAIR from a NOW pair, o_irq three clocks after the arm's clock");
  irq_quiet();
  irq_write_only(REG_IRQ_ENABLE, 32'(1) << IRQ_PAIR);
  irq_write(REG_PAIR_ARM, 32'h0, path);
  irq_expect(path + 2, 1'b0, "pair taken, two clocks after the arm");
  irq_expect(path + 3, ptp_build(), "pair taken, three clocks after the arm");
  irq_write_only(REG_IRQ_ENABLE, 32'h0);
  irq_check_source(IRQ_PAIR, ptp_build(), "IRQ_PAIR");

  chk.note("o_irq is the OR of every enabled and pending bit");
  irq_write_only(REG_CTRL, 32'h0);
  irq_quiet();
  irq_write_only(REG_STEP_LO, 32'd7);
  irq_write_only(REG_STEP_HI, 32'd0);
  clk_rst.clocks(6);
  irq_write(REG_IRQ_ENABLE, ((32'(1) << NUM_IRQ) - 1) & ~32'h4000, path);
  irq_expect(path + 2, 1'b0, "every other source enabled");
  irq_write(REG_IRQ_ENABLE, (32'(1) << NUM_IRQ) - 1, path);
  irq_expect(path + 2, 1'b1, "all enabled");
  irq_write(REG_IRQ_STATUS, ((32'(1) << NUM_IRQ) - 1) & ~32'h4000, path);
  irq_expect(path + 2, 1'b1, "clear of the other bits");
  irq_write(REG_IRQ_STATUS, 32'h4000, path);
  irq_expect(path + 2, 1'b0, "clear of the last bit");

  latch_frames_on = 1'b0;
  tb_if.idle_inputs();
  chk.check_eq("interrupt sources checked", irq_sources_checked, NUM_IRQ);
  chk.check(irq_changes_seen != 0, "changes of o_irq were watched");
  chk.note($sformatf("%0d changes of o_irq, each at a rising edge", irq_changes_seen));
  irq_watch_on = 1'b0;
  latch_env_on = 1'b0;
endtask

task automatic run_irq_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "irq_all": irq_all();
    default:   found = 1'b0;
  endcase
endtask
