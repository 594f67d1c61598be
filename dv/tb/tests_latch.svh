// Otley-DC LATCH tests

`include "odc_latch_env.svh"

odc_latch_pins latch_pins;
bit            latch_env_on = 1'b0;
int unsigned   latch_pin_checked;
int unsigned   latch_slot_reads;

localparam logic [14:0] LATCH_IRQ_BITS = 15'h0380;
localparam logic [11:0] LATCH_SLOT_LO[4] = '{
    REG_LATCH0_RISE_LO,
    REG_LATCH0_FALL_LO,
    REG_LATCH1_RISE_LO,
    REG_LATCH1_FALL_LO
};

// Drive the pins in the low phase and give the model every sampled clock
always @(negedge clk) begin
  if (latch_env_on) latch_pins.drive_clock(tb_if.cycle + 1);
end

always @(posedge clk) begin
  if (latch_env_on && hmodel != null && tb_if.rst_n === 1'b1)
    hmodel.latch.sample(tb_if.cycle + 1, tb_if.latch, tb_if.latch_fine);
end

// Reset the block and the models, enable the LATCH interrupts
task automatic latch_begin();
  latch_env_on = 1'b0;
  host_start();
  if (latch_pins == null) latch_pins = new(tb_if, hmodel.time_base);
  latch_pins.time_base = hmodel.time_base;
  latch_pins.clear();
  latch_pin_checked = 0;
  latch_slot_reads = 0;
  latch_env_on = 1'b1;
  host_write(REG_IRQ_ENABLE, 32'(LATCH_IRQ_BITS), 4'hF, "LATCH interrupts enabled");
endtask

task automatic latch_finish(bit need_pin = 1'b0);
  latch_wait_idle();
  host_read_only(REG_LATCH_STATUS, "final LATCH_STATUS");
  host_read_only(REG_IRQ_STATUS, "final IRQ_STATUS");
  chk.note($sformatf(
           "%0d pin changes, %0d edges taken, %0d dropped, %0d ignored, %0d reads, %0d pin checks",
           latch_pins.changes_driven,
           hmodel.latch.edges_seen,
           hmodel.latch.edges_dropped,
           hmodel.latch.edges_ignored,
           latch_slot_reads,
           latch_pin_checked
           ));
  if (need_pin && NUM_LATCH != 0)
    chk.check(latch_pin_checked != 0, "timestamps were checked against pin times");
  latch_env_on = 1'b0;
  host_finish();
endtask

// Wait until every scheduled change is driven and its conversion has landed
task automatic latch_wait_idle();
  while (!latch_pins.idle()) clk_rst.clocks(1);
  clk_rst.clocks(SEQ_BUDGET + 8);
endtask

// System time t ns after the next edge, with a random fraction
function automatic logic [95:0] latch_ahead(longint unsigned ns);
  return latch_pins.edge_time(tb_if.cycle + 1) + {64'(ns), $urandom};
endfunction

// Host access whose register-path clock is x
task automatic latch_write_at(longint unsigned x, logic [11:0] addr, logic [31:0] data,
                              logic [3:0] strb = 4'hF, string what = "");
  clk_rst.before_edge(x - 1);
  host_write(addr, data, strb, what);
  chk.check_eq({what, ": write on the path in the planned clock"}, apb.last.done_edge - 1, x);
endtask

task automatic latch_read_at(longint unsigned x, logic [11:0] addr, output logic [31:0] data,
                             input string what = "");
  clk_rst.before_edge(x - 1);
  host_read(addr, data, what);
  chk.check_eq({what, ": read on the path in the planned clock"}, apb.last.done_edge - 1, x);
endtask

// Read one slot low word first, then its fraction, and compare the value with
// the pin time of its edge when the pin model knows it
task automatic latch_read_slot(int s, string what = "");
  logic            [31:0] low;
  logic            [31:0] high;
  logic            [31:0] frac;
  ts_t                    seen;
  longint unsigned        k;
  int                     n;
  bit                     has_pin;
  host_read(LATCH_SLOT_LO[s], low, $sformatf("%s slot %0d low", what, s));
  host_read(LATCH_SLOT_LO[s] + 12'h4, high, $sformatf("%s slot %0d high", what, s));
  host_read(REG_LATCH_FRAC, frac, $sformatf("%s LATCH_FRAC", what));
  latch_slot_reads++;
  seen = {high, low, frac[8*s+:8]};
  n = s / 2;
  k = hmodel.latch.stamp_edge[s];
  has_pin = n < NUM_LATCH && k != 0 && latch_pins.pin_times[n].exists(k);
  if (has_pin && hmodel.latch.stamp_known[s]) begin
    logic [95:0] pin;
    ts_t pin_ts;
    longint error;
    longint limit;
    pin = latch_pins.pin_times[n][k];
    pin_ts = {pin[95:32], pin[31:24]};
    error = longint'($signed(seen - pin_ts));
    limit = FINE_EN ? HALF_STEP_TS + 1 : TICK_TS / 2 + 16;
    latch_pin_checked++;
    chk.check(error >= -limit && error <= limit, $sformatf(
              "%s slot %0d: timestamp %0h is %0d/256 ns from its pin edge %0h",
              what,
              s,
              seen,
              error,
              pin_ts
              ));
  end
endtask

task automatic latch_read_all(string what);
  host_read_only(REG_LATCH_STATUS, {what, " LATCH_STATUS"});
  host_read_only(REG_LATCH_CTRL, {what, " LATCH_CTRL"});
  for (int s = 0; s < NUM_LATCH_SLOTS; s++) latch_read_slot(s, what);
endtask

task automatic latch_clear(logic [7:0] bits = 8'hFF);
  host_write(REG_LATCH_STATUS, 32'(bits), 4'h1, "clear NEW and OVERRUN");
  host_write(REG_IRQ_STATUS, 32'(LATCH_IRQ_BITS), 4'hF, "clear LATCH interrupts");
endtask

task automatic latch_arm(logic [1:0] inputs, logic [1:0] continuous = 2'b00);
  host_write(REG_LATCH_CTRL, {22'h0, inputs, 6'h0, continuous}, 4'h3, "LATCH_CTRL arm");
endtask

// One pulse on an input, rising at t and falling width ns later
function automatic void latch_pulse(int n, logic [95:0] t, longint unsigned width_ns);
  void'(latch_pins.pin_change(n, 1'b1, t));
  void'(latch_pins.pin_change(n, 1'b0, t + {64'(width_ns), $urandom}));
endfunction

// Single-event mode: the first edge of each polarity after the arm, bit-exact
task automatic latch_single();
  latch_begin();
  latch_read_all("after reset");
  for (int round = 0; round < 12; round++) begin
    logic [95:0] t;
    chk.note($sformatf(
             "round %0d: arm, one pulse on each input, then pulses the slots ignore", round));
    latch_arm(2'b11);
    host_read_only(REG_LATCH_STATUS, "armed");
    t = latch_ahead(40 + $urandom_range(30));
    latch_pulse(0, t, 20 + $urandom_range(40));
    latch_pulse(1, t + {64'($urandom_range(30)), $urandom}, 20 + $urandom_range(40));
    latch_pulse(0, t + {64'd150, 32'h0}, 30);
    latch_pulse(1, t + {64'd160, 32'h0}, 30);
    latch_wait_idle();
    latch_read_all("single event");
    latch_clear();
    latch_read_all("after clear");
  end

  chk.note("arm one input at a time");
  latch_arm(2'b01);
  latch_pulse(0, latch_ahead(50), 25);
  latch_pulse(1, latch_ahead(60), 25);
  latch_wait_idle();
  latch_read_all("input 0 armed alone");
  latch_arm(2'b10);
  latch_pulse(0, latch_ahead(50), 25);
  latch_pulse(1, latch_ahead(60), 25);
  latch_wait_idle();
  latch_read_all("input 1 armed alone");
  latch_finish(1'b1);
endtask

// Continuous mode: newest edge kept, edges on a converting slot dropped
task automatic latch_continuous();
  logic [95:0] t;
  latch_begin();
  latch_arm(2'b00, 2'b11);
  host_read_only(REG_LATCH_CTRL, "both continuous");

  chk.note("slow pulse trains on both inputs, every edge kept");
  t = latch_ahead(60);
  for (int i = 0; i < 10; i++) begin
    latch_pulse(0, t + {64'(i * 40), $urandom}, 15);
    latch_pulse(1, t + {64'(i * 40 + 7), $urandom}, 17);
  end
  latch_wait_idle();
  latch_read_all("slow trains");
  latch_clear();

  chk.note("fast pulse trains, slots busy");
  for (int spacing = 2; spacing <= 12; spacing++) begin
    longint unsigned e;
    e = tb_if.cycle + 8;
    for (int i = 0; i < 6; i++) begin
      latch_pins.level_at(0, e + longint'(2 * i * spacing), 1'b1, 4'($urandom));
      latch_pins.level_at(0, e + longint'((2 * i + 1) * spacing), 1'b0, 4'($urandom));
      if (spacing % 3 != 0) begin
        latch_pins.level_at(1, e + longint'(2 * i * spacing + 1), 1'b1, 4'($urandom));
        latch_pins.level_at(1, e + longint'((2 * i + 1) * spacing + 1), 1'b0, 4'($urandom));
      end
    end
    latch_wait_idle();
    latch_read_all($sformatf("spacing %0d clocks", spacing));
    latch_clear();
  end

  chk.note("arm in continuous mode, used by the first edges after the switch to single-event mode");
  latch_arm(2'b11, 2'b11);
  latch_pulse(0, latch_ahead(50), 25);
  latch_pulse(1, latch_ahead(50), 25);
  latch_wait_idle();
  latch_read_all("arm written in continuous mode");
  host_write(REG_LATCH_CTRL, 32'h0, 4'h1, "single event");
  host_read_only(REG_LATCH_STATUS, "arms kept");
  latch_pulse(0, latch_ahead(50), 25);
  latch_pulse(1, latch_ahead(50), 25);
  latch_pulse(0, latch_ahead(150), 25);
  latch_pulse(1, latch_ahead(150), 25);
  latch_wait_idle();
  latch_read_all("single after continuous");
  latch_finish(1'b1);
endtask

// Pulses at true times, seen through an oscillator 100 ppm fast with wander
task automatic latch_true();
  real start;
  latch_begin();
  latch_pins.osc = new(100.0, 0.5, 5.0, 32);
  latch_pins.osc.restart(longint'(tb_if.cycle), 0.0);
  for (int round = 0; round < 16; round++) begin
    real t;
    chk.note(
        $sformatf(
        "round %0d: pulses at true times, %s mode", round, round % 2 ? "continuous" : "single-event"
        ));
    latch_arm(2'b11, round % 2 ? 2'b11 : 2'b00);
    t = latch_pins.osc.edge_time(longint'(tb_if.cycle) + 20) +
        real'($urandom_range(100000)) / 1000.0;
    for (int i = 0; i < 3; i++) begin
      real width;
      width = 8.0 + real'($urandom_range(40000)) / 1000.0;
      void'(latch_pins.pin_change_true(0, 1'b1, t));
      void'(latch_pins.pin_change_true(0, 1'b0, t + width));
      void'(latch_pins.pin_change_true(1, 1'b1, t + width / 3.0));
      void'(latch_pins.pin_change_true(1, 1'b0, t + width * 2.0));
      t += 120.0 + real'($urandom_range(1000)) / 1000.0;
    end
    latch_wait_idle();
    latch_read_all("true-time pulses");
    latch_clear();
  end
  latch_pins.osc = null;
  latch_finish(1'b1);
endtask

// Edges that meet arms, mode writes, results, steps, reads and clears
task automatic latch_meet();
  longint unsigned e;
  logic [31:0] data;
  bit rising;
  latch_begin();

  chk.note("edges on both inputs and both polarities in one clock");
  latch_arm(2'b11);
  e = tb_if.cycle + 6;
  latch_pins.level_at(0, e, 1'b1, 4'd3);
  latch_pins.level_at(1, e, 1'b1, 4'd12);
  latch_wait_idle();
  latch_read_all("two rising in one clock");
  latch_arm(2'b11);
  e = tb_if.cycle + 6;
  latch_pins.level_at(0, e, 1'b0, 4'd0);
  latch_pins.level_at(1, e, 1'b0, 4'd15);
  latch_wait_idle();
  latch_read_all("two falling in one clock");
  latch_arm(2'b11);
  e = tb_if.cycle + 6;
  latch_pins.level_at(0, e, 1'b1, 4'd7);
  latch_pins.level_at(1, e, 1'b1, 4'd8);
  latch_pins.level_at(0, e + 1, 1'b0, 4'd1);
  latch_pins.level_at(1, e + 1, 1'b0, 4'd14);
  latch_wait_idle();
  latch_read_all("four slots in two clocks");
  latch_arm(2'b11, 2'b11);
  e = tb_if.cycle + 6;
  latch_pins.level_at(0, e, 1'b1, 4'd2);
  latch_pins.level_at(1, e, 1'b1, 4'd9);
  latch_pins.level_at(0, e + 2, 1'b0, 4'd4);
  latch_pins.level_at(1, e + 2, 1'b0, 4'd6);
  latch_pins.level_at(0, e + 4, 1'b1, 4'd5);
  latch_pins.level_at(1, e + 4, 1'b1, 4'd10);
  latch_wait_idle();
  latch_read_all("continuous, four slots queued");
  latch_clear();

  chk.note("an edge in the clock of an arm write, slot armed and not armed");
  host_write(REG_LATCH_CTRL, 32'h0, 4'h1, "single event");
  for (int armed_before = 0; armed_before < 2; armed_before++) begin
    for (int offset = -1; offset <= 1; offset++) begin
      if (armed_before != 0) latch_arm(2'b01);
      e = tb_if.cycle + 8;
      void'(latch_pins.toggle_at(0, e + longint'(offset), 4'($urandom)));
      latch_write_at(e, REG_LATCH_CTRL, 32'h0000_0100, 4'h2, $sformatf(
                     "arm with an edge %0d clocks away", offset));
      host_read_only(REG_LATCH_STATUS, "arm after the edge");
      latch_wait_idle();
      latch_read_all($sformatf("edge at offset %0d, armed before %0d", offset, armed_before));
      latch_clear();
      // Use up or keep the arm with one more edge
      void'(latch_pins.toggle_at(0, tb_if.cycle + 6, 4'($urandom)));
      latch_wait_idle();
      latch_read_all("edge after the arm write");
      latch_clear();
    end
  end

  chk.note("an edge in the clock of a mode write");
  for (int offset = -1; offset <= 1; offset++) begin
    latch_arm(2'b00, 2'b00);
    e = tb_if.cycle + 8;
    void'(latch_pins.toggle_at(1, e + longint'(offset), 4'($urandom)));
    latch_write_at(e, REG_LATCH_CTRL, 32'h0000_0002, 4'h1, "continuous with an edge");
    latch_wait_idle();
    latch_read_all($sformatf("mode write, edge at offset %0d", offset));
    e = tb_if.cycle + 8;
    void'(latch_pins.toggle_at(1, e + longint'(offset), 4'($urandom)));
    latch_write_at(e, REG_LATCH_CTRL, 32'h0000_0000, 4'h1, "single with an edge");
    latch_wait_idle();
    latch_read_all($sformatf("mode write back, edge at offset %0d", offset));
    latch_clear();
  end

  chk.note("an arm or a mode change while the slot converts, and an edge in the result clock");
  for (int gap = 1; gap <= 5; gap++) begin
    latch_arm(2'b01, 2'b00);
    e = tb_if.cycle + 8;
    void'(latch_pins.toggle_at(0, e, 4'($urandom)));
    void'(latch_pins.toggle_at(0, e + longint'(gap), 4'($urandom)));
    void'(latch_pins.toggle_at(0, e + longint'(gap) + 1, 4'($urandom)));
    void'(latch_pins.toggle_at(0, e + longint'(gap) + 3, 4'($urandom)));
    latch_write_at(e + 1, REG_LATCH_CTRL, 32'h0000_0100, 4'h2, "arm while converting");
    latch_wait_idle();
    latch_read_all($sformatf("arm while converting, next edges %0d clocks on", gap));
    latch_clear();
  end
  for (int gap = 1; gap <= 5; gap++) begin
    host_write(REG_LATCH_CTRL, 32'h0000_0003, 4'h1, "continuous");
    e = tb_if.cycle + 8;
    latch_pins.level_at(1, e, 1'b1, 4'($urandom));
    latch_pins.level_at(1, e + longint'(gap), 1'b0, 4'($urandom));
    latch_pins.level_at(1, e + longint'(gap) + 1, 1'b1, 4'($urandom));
    latch_pins.level_at(1, e + longint'(gap) + 3, 1'b0, 4'($urandom));
    latch_write_at(e + 1, REG_LATCH_CTRL, 32'h0000_0000, 4'h1, "single while converting");
    latch_wait_idle();
    latch_read_all($sformatf("mode change while converting, gap %0d", gap));
    latch_clear();
  end

  chk.note("edge of a slot in the clock of its own result");
  host_write(REG_LATCH_CTRL, 32'h0000_0001, 4'h1, "input 0 continuous");
  for (int gap = 2; gap <= 6; gap++) begin
    e = tb_if.cycle + 8;
    latch_pins.level_at(0, e, 1'b1, 4'($urandom));
    latch_pins.level_at(0, e + 1, 1'b0, 4'($urandom));
    latch_pins.level_at(0, e + 1 + longint'(gap), 1'b1, 4'($urandom));
    latch_pins.level_at(0, e + 2 + longint'(gap), 1'b0, 4'($urandom));
    latch_wait_idle();
    latch_read_all($sformatf("second rise %0d clocks after the first", gap + 1));
    latch_clear();
  end

  chk.note("host read of a slot in the clock of its landing and in the next clock");
  for (int delta = -1; delta <= 1; delta++) begin
    e = tb_if.cycle + 8;
    rising = latch_pins.toggle_at(0, e, 4'($urandom));
    latch_read_at(e + 4 + longint'(delta), rising ? REG_LATCH0_RISE_LO : REG_LATCH0_FALL_LO, data,
                  "low word near landing");
    latch_read_at(apb.last.done_edge + 2, rising ? REG_LATCH0_RISE_HI : REG_LATCH0_FALL_HI, data,
                  "high word");
    latch_wait_idle();
    latch_read_all("after the landing read");
    e = tb_if.cycle + 8;
    void'(latch_pins.toggle_at(0, e, 4'($urandom)));
    latch_read_at(e + 4 + longint'(delta), REG_LATCH_STATUS, data, "status near landing");
    latch_read_at(apb.last.done_edge + 2, REG_LATCH_FRAC, data, "fraction after landing");
    latch_wait_idle();
  end

  chk.note("landing, dropped edge and clear of the same bit in one clock");
  for (int delta = -1; delta <= 1; delta++) begin
    latch_clear();
    e = tb_if.cycle + 8;
    void'(latch_pins.toggle_at(0, e, 4'($urandom)));
    void'(latch_pins.toggle_at(0, e + 1, 4'($urandom)));
    void'(latch_pins.toggle_at(0, e + 2, 4'($urandom)));
    latch_write_at(e + 2 + longint'(delta), REG_LATCH_STATUS, 32'h0000_00FF, 4'h1,
                   "clear near the drop");
    host_read_only(REG_LATCH_STATUS, "after the clear near the drop");
    latch_wait_idle();
    latch_read_all("after the clear near the drop");
  end
  for (int delta = -1; delta <= 1; delta++) begin
    latch_clear();
    e = tb_if.cycle + 8;
    void'(latch_pins.toggle_at(0, e, 4'($urandom)));
    void'(latch_pins.toggle_at(1, e + 2, 4'($urandom)));
    latch_write_at(e + 4 + longint'(delta), REG_LATCH_STATUS, 32'h0000_00FF, 4'h1,
                   "clear near the landing");
    host_read_only(REG_LATCH_STATUS, "after the clear near the landing");
    latch_wait_idle();
    latch_read_all("after the clear near the landing");
  end

  chk.note("a step or load between an edge and its result, and in the edge clock");
  host_write(REG_LATCH_CTRL, 32'h0000_0003, 4'h1, "both continuous");
  for (int offset = -1; offset <= 6; offset++) begin
    longint unsigned path;
    e = tb_if.cycle + 12;
    void'(latch_pins.toggle_at(0, e, 4'($urandom)));
    void'(latch_pins.toggle_at(1, e, 4'($urandom)));
    // A high-word write on the path in clock x lands with its strobe in
    // clock x + 3. Odd offsets load the time instead of stepping it.
    path = e + longint'(offset) - 3;
    if (offset % 2 == 0) begin
      host_write(REG_STEP_LO, 32'(1000 * (offset + 2)), 4'hF, "STEP_LO");
      latch_write_at(path, REG_STEP_HI, 32'h0, 4'hF, $sformatf(
                     "step strobe %0d clocks after the edge", offset));
    end else begin
      host_write(REG_LOAD_LO, $urandom, 4'hF, "LOAD_LO");
      latch_write_at(path, REG_LOAD_HI, 32'h7, 4'hF, $sformatf(
                     "load strobe %0d clocks after the edge", offset));
    end
    latch_wait_idle();
    latch_read_all($sformatf("step strobe at edge + %0d", offset));
  end
  latch_finish();
endtask

// Edges during reset, in the first clocks after it, and a conversion cut by it
task automatic latch_reset();
  latch_begin();
  for (int cut = 0; cut < 6; cut++) begin
    longint unsigned e;
    chk.note($sformatf("reset %0d clocks after an edge, edges during reset", cut));
    latch_arm(2'b11, 2'(cut));
    e = tb_if.cycle + 6;
    void'(latch_pins.toggle_at(0, e, 4'($urandom)));
    void'(latch_pins.toggle_at(1, e, 4'($urandom)));
    clk_rst.before_edge(e + longint'(cut));
    host_irq_check_en = 1'b0;
    clk_rst.assert_reset();
    for (int i = 0; i < 4; i++) begin
      void'(latch_pins.toggle_at(i % 2, tb_if.cycle + 2, 4'($urandom)));
      clk_rst.clocks(2);
    end

    // Edges in the first four clocks after reset, the arm written in the first
    void'(latch_pins.toggle_at(0, tb_if.cycle + 2, 4'($urandom)));
    void'(latch_pins.toggle_at(1, tb_if.cycle + 3, 4'($urandom)));
    void'(latch_pins.toggle_at(0, tb_if.cycle + 4, 4'($urandom)));
    void'(latch_pins.toggle_at(1, tb_if.cycle + 5, 4'($urandom)));
    clk_rst.clocks(1);
    clk_rst.release_reset();
    hmodel.reset(tb_if.cycle + 1);
    host_irq_check_en = 1'b1;
    host_write(REG_LATCH_CTRL, 32'h0000_0300 | 32'(cut % 4), 4'h3, "arm in the first clock");
    host_write(REG_IRQ_ENABLE, 32'(LATCH_IRQ_BITS), 4'hF, "LATCH interrupts enabled");
    latch_wait_idle();
    latch_read_all("after reset");
    void'(latch_pins.toggle_at(0, tb_if.cycle + 6, 4'($urandom)));
    void'(latch_pins.toggle_at(1, tb_if.cycle + 6, 4'($urandom)));
    latch_wait_idle();
    latch_read_all("first edges after reset");
  end

  chk.note("edges in each of the first clocks after reset");
  for (int first = 0; first < 5; first++) begin
    host_irq_check_en = 1'b0;
    clk_rst.assert_reset();
    clk_rst.clocks(2);
    void'(latch_pins.toggle_at(0, tb_if.cycle + 2 + longint'(first), 4'($urandom)));
    void'(latch_pins.toggle_at(1, tb_if.cycle + 3 + longint'(first), 4'($urandom)));
    clk_rst.clocks(1);
    clk_rst.release_reset();
    hmodel.reset(tb_if.cycle + 1);
    host_irq_check_en = 1'b1;
    host_write(REG_LATCH_CTRL, 32'h0000_0301, 4'h3, "arm in the first clock");
    latch_wait_idle();
    latch_read_all($sformatf("edges from clock %0d after reset", first + 1));
  end
  host_write(REG_IRQ_ENABLE, 32'(LATCH_IRQ_BITS), 4'hF, "LATCH interrupts enabled");
  latch_arm(2'b11);
  latch_pulse(0, latch_ahead(40), 20);
  latch_pulse(1, latch_ahead(45), 20);
  latch_wait_idle();
  latch_read_all("pulses after the resets");
  latch_finish(1'b1);
endtask

// Random edges, modes, arms and clears, every register against the model
task automatic latch_random();
  int rounds;
  bit burst;
  latch_begin();
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 150;
  for (int round = 0; round < rounds; round++) begin
    int edges;
    longint unsigned e;
    case ($urandom_range(
        3
    ))
      0: latch_arm(2'($urandom), 2'($urandom));
      1: host_write(REG_LATCH_CTRL, $urandom, 4'($urandom), "random LATCH_CTRL");
      2: host_write(REG_LATCH_STATUS, $urandom, 4'($urandom), "random LATCH_STATUS");
      default: ;
    endcase
    edges = $urandom_range(12, 1);
    e = tb_if.cycle + 8;
    burst = $urandom_range(2) == 0;
    for (int i = 0; i < edges; i++) begin
      int n;
      n = $urandom_range(1);
      e += burst ? $urandom_range(2, 1) : $urandom_range(6, 1);
      if (!burst && $urandom_range(
              3
          ) == 0 && !latch_pins.drive[n].exists(
              e
          ) && !latch_pins.drive[n].exists(
              e - 1
          ) && !latch_pins.drive[n].exists(
              e + 1
          )) begin
        // A pin change inside clock e - 2, seen at edge e
        longint unsigned seen_at;
        seen_at = latch_pins.pin_change(
            n,
            !latch_pins.planned[n],
            latch_pins.edge_time(
                e - 2) - 96'({$urandom, $urandom} % 64'h1_E000_0000)
        );
        chk.check_eq("pin change seen at its planned edge", seen_at, e);
      end else if (!latch_pins.drive[n].exists(e)) begin
        void'(latch_pins.toggle_at(n, e, 4'($urandom)));
      end
      if ($urandom_range(4) == 0 && !latch_pins.drive[1-n].exists(e))
        void'(latch_pins.toggle_at(1 - n, e, 4'($urandom)));
    end

    // Reads and writes in the middle of the traffic
    repeat ($urandom_range(
        4
    )) begin
      int s;
      s = $urandom_range(3);
      case ($urandom_range(
          3
      ))
        0: host_read_only(REG_LATCH_STATUS, "status under traffic");
        1: host_write(REG_LATCH_CTRL, $urandom, 4'($urandom), "LATCH_CTRL under traffic");
        2: host_write(REG_LATCH_STATUS, $urandom, 4'h1, "clear under traffic");
        default:
        host_read_only(LATCH_SLOT_LO[s] + 12'(4 * $urandom_range(1)), "slot under traffic");
      endcase
    end
    latch_wait_idle();
    latch_read_all($sformatf("random round %0d", round));
    if ($urandom_range(3) == 0) latch_clear(8'($urandom));
  end
  latch_finish();
endtask

// Pins toggle, registers of unbuilt inputs read zero and writes change nothing
task automatic latch_absent();
  latch_begin();
  for (int round = 0; round < 4; round++) begin
    host_write(REG_LATCH_CTRL, 32'hFFFF_FFFF, 4'hF, "all LATCH_CTRL bits");
    for (int i = 0; i < 40; i++)
    void'(latch_pins.toggle_at(i % 2, tb_if.cycle + 4 + longint'(i), 4'($urandom)));
    latch_wait_idle();
    latch_read_all("pins toggling");
    host_write(REG_LATCH_STATUS, 32'hFFFF_FFFF, 4'hF, "all LATCH_STATUS bits");
    host_read_map("whole map");
  end
  latch_finish();
endtask

// Frame-side inputs for tests that run beside the LATCH pins
frame_stim_t           latch_fstim            [longint unsigned];
logic            [7:0] latch_fexp             [longint unsigned];
bit                    latch_frames_on = 1'b0;
int unsigned           latch_fbytes_checked;
longint unsigned       latch_worst_latency;

always @(negedge clk) begin
  if (latch_frames_on) begin
    frame_stim_t item;
    longint unsigned next;
    // Outputs seen in this low phase belong to the clock that ends at the next edge
    next = tb_if.cycle + 1;
    if (latch_fexp.exists(next)) begin
      latch_fbytes_checked++;
      chk.check(tb_if.dg_rvalid === 1'b1 && tb_if.dg_rdata === latch_fexp[next], $sformatf(
                "inserted byte in clock %0d: valid %b data 0x%02h, expected 0x%02h",
                next,
                tb_if.dg_rvalid,
                tb_if.dg_rdata,
                latch_fexp[next]
                ));
      latch_fexp.delete(next);
    end else begin
      chk.check(tb_if.dg_rvalid === 1'b0, $sformatf("no read data in clock %0d", next));
    end
    item = latch_fstim.exists(next) ? latch_fstim[next] : '0;
    tb_if.sof_valid = item.sof_valid;
    for (int port = 0; port < MAX_PORTS; port++) tb_if.sof_phase[port] = {1'b0, item.sof_phase[port]};
    tb_if.dg_valid = item.dg_valid;
    tb_if.dg_addr = item.dg_addr;
    tb_if.dg_read = item.dg_read;
    tb_if.dg_write = item.dg_write;
    tb_if.dg_wdata = item.dg_wdata;
    tb_if.dg_frame_end = item.dg_frame_end;
    tb_if.dg_frame_ok = item.dg_frame_ok;
    latch_fstim.delete(next);
  end
end

function automatic void latch_put_sof(int port, longint unsigned e, logic [3:0] code);
  frame_stim_t item;
  item = latch_fstim.exists(e) ? latch_fstim[e] : '0;
  item.sof_valid[port] = 1'b1;
  item.sof_phase[port] = code;
  latch_fstim[e] = item;
endfunction

function automatic void latch_put_byte(longint unsigned e, logic [11:0] addr, bit rd, bit wr,
                                       logic [7:0] data);
  frame_stim_t item;
  item = latch_fstim.exists(e) ? latch_fstim[e] : '0;
  item.dg_valid = 1'b1;
  item.dg_addr = addr;
  item.dg_read = rd;
  item.dg_write = wr;
  item.dg_wdata = data;
  latch_fstim[e] = item;
endfunction

function automatic void latch_put_end(longint unsigned e, bit ok);
  frame_stim_t item;
  item = latch_fstim.exists(e) ? latch_fstim[e] : '0;
  item.dg_frame_end = 1'b1;
  item.dg_frame_ok = ok;
  latch_fstim[e] = item;
endfunction

// Four LATCH conversions in one byte time beside a port-0 frame job, three
// port conversions, both SYNC jobs and a host offset commit
task automatic latch_bound();
  logic [31:0] data;
  logic        err;
  latch_begin();
  latch_fbytes_checked = 0;
  latch_frames_on = 1'b1;
  host_write(REG_LATCH_CTRL, 32'h0000_0003, 4'h1, "both continuous");
  host_write(REG_SYNC0_CYCLE, 32'd1000, 4'hF, "SYNC0_CYCLE");
  host_write(REG_SYNC0_WIDTH, 32'd100, 4'hF, "SYNC0_WIDTH");
  host_write(REG_SYNC1_SHIFT, 32'd0, 4'hF, "SYNC1_SHIFT");
  latch_worst_latency = 0;
  for (int shift = -14; shift <= 20; shift++) begin
    bit seen_new[NUM_LATCH_SLOTS];
    longint unsigned poll_first;
    longint unsigned clear_at;
    longint unsigned poll_last;
    longint unsigned base;
    longint unsigned sof;
    longint unsigned l;
    logic [3:0] code[MAX_PORTS];
    ts_t t0;
    ts_t comp;
    ts_t local_time;
    logic [63:0] old_offset;
    logic [63:0] new_offset;
    chk.note($sformatf("LATCH edges %0d clocks from the other requests", shift));
    host_write(REG_LATCH_STATUS, 32'hFF, 4'h1, "clear NEW and OVERRUN");
    host_write(REG_RX_ARM, 32'h1, 4'hF, "host arm");
    old_offset = 64'(shift + 14);
    new_offset = 64'(shift + 15);
    host_write(REG_OFFSET_LO, new_offset[31:0], 4'hF, "OFFSET_LO");

    // Plan the frame, the port returns and the LATCH edges around clock base
    base = tb_if.cycle + 40;
    sof  = base + 2;
    foreach (code[k]) code[k] = 4'($urandom);
    latch_put_sof(0, sof, code[0]);
    for (int k = 1; k < MAX_PORTS; k++) latch_put_sof(k, sof + longint'(k), code[k]);
    latch_put_byte(sof + 42, REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00);
    latch_put_end(sof + 90, 1'b1);
    l = base + 1 + longint'(shift);

    // A falling edge of input 1 just before puts the SYNC jobs ahead of the
    // LATCH jobs in the round-robin order. It must land before the other
    // requests start, so later edges go without it.
    if (shift <= 6) begin
      void'(latch_pins.toggle_at(1, l - 16, 4'($urandom)));
      void'(latch_pins.toggle_at(1, l - 12, 4'($urandom)));
    end
    void'(latch_pins.toggle_at(0, l, 4'($urandom)));
    void'(latch_pins.toggle_at(1, l, 4'($urandom)));
    void'(latch_pins.toggle_at(0, l + 2, 4'($urandom)));
    void'(latch_pins.toggle_at(1, l + 2, 4'($urandom)));
    hmodel.latch.contend(l, l + 2);

    // Clear NEW of the early edges between their landing and the later edges
    if (shift <= -2) clear_at = base + longint'(shift) - 1;
    else if (shift <= 1) clear_at = base - 3;
    else clear_at = base + 6;
    if (clear_at < base && shift <= 6)
      latch_write_at(clear_at, REG_LATCH_STATUS, 32'h0C, 4'h1, "clear NEW of input 1");

    // SYNC0 and SYNC1 activation with a late start, then the offset commit
    clk_rst.before_edge(base - 1);
    host_write(REG_SYNC_CTRL, SYNC1_EN ? 32'h3 : 32'h1, 4'hF, "activate SYNC late");
    chk.check_eq("activation on the path in the planned clock", apb.last.done_edge - 1, base);
    host_write(REG_OFFSET_HI, new_offset[63:32], 4'hF, "OFFSET_HI");
    chk.check_eq("offset commit on the path in the planned clock", apb.last.done_edge - 1,
                 base + 3);
    if (clear_at > base && shift <= 6)
      latch_write_at(clear_at, REG_LATCH_STATUS, 32'h0C, 4'h1, "clear NEW of input 1");

    // Frame time and inserted byte from the model arithmetic
    odc_frame_model::frame_job(hmodel.time_base.timestamp(sof), code[0], 32'h0, 64'h0, t0, comp,
                               local_time);
    latch_fexp[sof+42+DG_RD_LATENCY] = comp[15:8];

    // Poll NEW every three clocks, the last read in the clock after the bound
    // of the later edges, and bracket each slot's result clock
    poll_last = l + 2 + SEQ_BUDGET + 1;
    poll_first = poll_last - 3 * ((poll_last - tb_if.cycle - 2) / 3);
    for (longint unsigned x = poll_first; x <= poll_last; x += 3) begin
      latch_read_at(x, REG_LATCH_STATUS, data, "status before the bound");
      for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
        longint unsigned k;
        k = l + ((s % 2 == 1) ? 2 : 0);
        if (data[s] && !seen_new[s] && x > k) begin
          seen_new[s] = 1'b1;
          if (x - 1 - k > latch_worst_latency) latch_worst_latency = x - 1 - k;
        end
      end
    end
    if (NUM_LATCH != 0)
      chk.check_eq("NEW of all built slots at the bound", data[3:0], NUM_LATCH == 2 ? 4'hF : 4'h3);
    foreach (seen_new[s]) seen_new[s] = 1'b0;
    while (latch_fstim.size() != 0 || latch_fexp.size() != 0) clk_rst.clocks(1);
    clk_rst.clocks(SEQ_BUDGET + 4);
    latch_read_all("after the bound");

    // Receive times of the frame, with either offset in force at its jobs
    apb.read(REG_RX_STATUS, data, err);
    chk.check_eq("RX_STATUS DONE, VALID and LOOP_RANGE", {data[15:13], data[11:8], data[0]}, {
                 3'b000, 4'((1 << NUM_PORTS) - 1), 1'b1});
    apb.read(REG_RX0_LO, data, err);
    chk.check(data == 32'(t0[71:8] - old_offset) || data == 32'(t0[71:8] - new_offset), $sformatf(
              "RX0_LO 0x%08h from t0 0x%0h", data, t0));
    // A port capture inside the offset-step window sees the time before or
    // after the step
    for (int k = 1; k < NUM_PORTS; k++) begin
      odc_port_result_t r[2];
      logic [31:0] loop_seen;
      ts_t raw;
      raw = hmodel.time_base.timestamp(sof + longint'(k));
      r[0] = odc_frame_model::port_job(raw, code[k], t0, 32'h0, 64'h0);
      r[1] = odc_frame_model::port_job(
          hmodel.time_base.known(
              sof + longint'(k)
          ) ? raw : raw - {new_offset - old_offset, 8'h00},
          code[k],
          t0,
          32'h0,
          64'h0
      );
      apb.read(REG_RX1 + 12'(4 * (k - 1)), data, err);
      apb.read(REG_LOOP1 + 12'(4 * (k - 1)), loop_seen, err);
      chk.check(
          (data == 32'(r[0].t_k[39:8] - old_offset) ||
                 data == 32'(r[0].t_k[39:8] - new_offset)) &&
                loop_seen == (LOOP_DIFF_EN ? odc_frame_model::saturate32(
          r[0].loop
          ) : 32'h0) || (data == 32'(r[1].t_k[39:8] - old_offset) ||
                         data == 32'(r[1].t_k[39:8] - new_offset)) &&
              loop_seen == (LOOP_DIFF_EN ? odc_frame_model::saturate32(
          r[1].loop) : 32'h0), $sformatf(
          "RX%0d 0x%08h and LOOP%0d 0x%08h from t%0d 0x%0h or 0x%0h",
          k,
          data,
          k,
          loop_seen,
          k,
          r[0].t_k,
          r[1].t_k
          ));
    end
    apb.read(REG_DG_STATUS, data, err);
    chk.check_eq("DG_STATUS, no NOT_READY or SPACING", data, 32'h0);
    apb.read(REG_SYNC_STATUS, data, err);
    chk.check_eq("SYNC_STATUS START_LATE, outputs stopped", {data[8], data[1:0]}, 3'b100);
    apb.write(REG_SYNC_STATUS, 32'h3F00, 4'hF, err);
    apb.write(REG_RX_STATUS, 32'hF, 4'hF, err);

    host_wait_known();
  end
  latch_frames_on = 1'b0;
  tb_if.idle_inputs();
  host_write(REG_IRQ_STATUS, 32'h7FFF, 4'hF, "clear every interrupt");
  chk.check(latch_fbytes_checked != 0, "inserted bytes were checked");
  chk.note($sformatf(
           "latest LATCH result seen by clock k + %0d of its edge clock k", latch_worst_latency));
  latch_finish();
endtask

// Datagram reads of every LATCH register, and datagram writes that are ignored
task automatic latch_dg_read();
  longint unsigned sof;
  latch_begin();
  latch_fbytes_checked = 0;
  latch_frames_on = 1'b1;
  for (int round = 0; round < 4; round++) begin
    int at;
    latch_arm(2'b11, 2'(round));
    latch_pulse(0, latch_ahead(40), 20 + round);
    latch_pulse(1, latch_ahead(50), 30 + round);
    latch_wait_idle();
    latch_read_all("before the frame");

    // One frame reading 0x300 to 0x337 byte by byte, with writes in between
    sof = tb_if.cycle + 20;
    latch_put_sof(0, sof, 4'($urandom));
    hmodel.dg_start_of_frame(sof);
    hmodel.settle(tb_if.cycle + 1);
    at = 42;
    for (int unsigned addr = REG_LATCH_CTRL; addr < REG_LATCH_FRAC + 8; addr++) begin
      logic [63:0] group;
      bit known;
      logic [11:0] a;
      a = 12'(addr);
      if (a[11:3] == REG_LATCH_CTRL[11:3])
        group = {
          hmodel.latch.word_value(REG_LATCH_STATUS), hmodel.latch.word_value(REG_LATCH_CTRL)
        };
      else if (a[11:3] == REG_LATCH_FRAC[11:3])
        group = {32'h0, hmodel.latch.word_value(REG_LATCH_FRAC)};
      else if (a[11:3] == 9'h61) group = 64'h0;
      else group = hmodel.latch.group_value(a[11:3], tb_if.cycle + 1, known);
      latch_put_byte(sof + longint'(at), a, 1'b1, (addr % 11) == 0, 8'($urandom));
      void'(hmodel.dg_read_strobe(a, sof + longint'(at)));
      if ((addr % 11) == 0) hmodel.dg_write_strobe(a, 8'h00, sof + longint'(at));
      latch_fexp[sof+longint'(at)+DG_RD_LATENCY] = group[8*a[2:0]+:8];
      at += 1 + (addr % 3);
    end
    latch_put_end(sof + longint'(at) + 42, 1'b1);
    hmodel.dg_frame_end(1'b1, sof + longint'(at) + 42);
    while (latch_fstim.size() != 0 || latch_fexp.size() != 0) clk_rst.clocks(1);
    clk_rst.clocks(8);
    hmodel.latch.others_granted();
    host_read_only(REG_DG_IGNORED, "ignored datagram writes");
    latch_read_all("after the frame");
    host_write(REG_DG_STATUS, 32'hFF, 4'hF, "clear DG_STATUS");
    host_write(REG_DG_IGNORED, 32'h0, 4'hF, "clear DG_IGNORED");
    latch_clear();
  end
  latch_frames_on = 1'b0;
  tb_if.idle_inputs();
  host_write(REG_IRQ_STATUS, 32'h7FFF, 4'hF, "clear every interrupt");
  chk.check(latch_fbytes_checked != 0, "datagram read bytes were checked");
  latch_finish(1'b1);
endtask

task automatic run_latch_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "latch_single": latch_single();
    "latch_continuous": latch_continuous();
    "latch_true": latch_true();
    "latch_meet": latch_meet();
    "latch_reset": latch_reset();
    "latch_random": latch_random();
    "latch_absent": latch_absent();
    "latch_bound": latch_bound();
    "latch_dg_read": latch_dg_read();
    default: found = 1'b0;
  endcase
endtask
