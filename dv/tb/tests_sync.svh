// Otley-DC SYNC tests

`include "odc_sync_env.svh"

odc_sync_timeline sync_time;
odc_sync_model    sync_model;
odc_sync_recorder sync_rec;
odc_delay_cell    sync_delay;
int unsigned      sync_compared[2];
int unsigned      sync_placed_checked;

localparam logic [1:0] SYNC_CYCLIC = 2'd0;
localparam logic [1:0] SYNC_SINGLE = 2'd1;
localparam logic [1:0] SYNC_ACK = 2'd2;

// Time in ns of the clock that ends at an edge
function automatic logic [63:0] sync_ns(longint unsigned edge_num);
  logic [95:0] t;
  t = sync_time.at(edge_num);
  return t[95:32];
endfunction

function automatic logic [63:0] sync_now();
  return sync_ns(tb_if.cycle + 1);
endfunction

// Reset the block, then load a start time
task automatic sync_begin(logic [63:0] load_ns);
  if (sync_time == null) sync_time = new();
  if (sync_model == null) sync_model = new(FINE_EN, SYNC1_EN, sync_time);
  if (sync_delay == null) sync_delay = new(FINE_EN);
  if (sync_rec == null) begin
    sync_rec = new(tb_if);
    fork
      sync_rec.run();
    join_none
  end
  clk_rst.reset(8);

  // Forget output changes of the random start state before the first reset
  sync_rec.edges[0].delete();
  sync_rec.edges[1].delete();
  sync_rec.unknown_count = 0;
  sync_time.anchor(tb_if.cycle + 1, '0);
  sync_model.reset(tb_if.cycle + 1);
  chk.note($sformatf("reset released, first clock ends at edge %0d", tb_if.cycle + 1));
  if (load_ns != 0) sync_load(load_ns);
endtask

// The model takes the register-path clock of a write as the clock before pready
function automatic void sync_check_path(apb_result_t result);
  chk.check(result.completed && result.slverr === 1'b0 && result.done_edge == result.setup_edge + 2,
            $sformatf("write 0x%03h completes in three clocks without error", result.addr));
endfunction

// Register write with the model told about it
task automatic sync_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  apb_result_t result;
  apb.access(1'b1, addr, data, strb, result);
  sync_check_path(result);
  if (addr >= REG_SYNC_CTRL && addr < REG_LATCH_CTRL && !(addr[11:3] == REG_SYNC0_START_LO[11:3] ||
                                                          addr[11:3] == REG_SYNC0_NEXT_LO[11:3] ||
                                                          addr[11:3] == REG_SYNC1_NEXT_LO[11:3]))
    sync_model.write(addr, {data, data}, addr[2] ? {strb, 4'h0} : {4'h0, strb}, result.done_edge - 1);
endtask

// Start time pair, low word first
task automatic sync_write_start(logic [63:0] value);
  apb_result_t result;
  apb.access(1'b1, REG_SYNC0_START_LO, value[31:0], 4'hF, result);
  sync_check_path(result);
  apb.access(1'b1, REG_SYNC0_START_HI, value[63:32], 4'hF, result);
  sync_check_path(result);
  sync_model.write(REG_SYNC0_START_LO, value, 8'hFF, result.done_edge - 1);
endtask

// Load or step of the time, landing three clocks after the high-word write
task automatic sync_time_command(logic [11:0] addr, logic [63:0] value);
  apb_result_t     result;
  longint unsigned landing;
  apb.access(1'b1, addr, value[31:0], 4'hF, result);
  sync_check_path(result);
  apb.access(1'b1, addr + 12'h4, value[63:32], 4'hF, result);
  sync_check_path(result);
  landing = result.done_edge - 1 + 3;
  if (addr == REG_STEP_LO && value == 0) return;
  sync_model.advance(landing - 1);
  if (addr == REG_LOAD_LO) sync_time.load_at(landing, value);
  else sync_time.step_at(landing, value);
  sync_model.step(landing);
  clk_rst.before_edge(landing + 1);
endtask

task automatic sync_load(logic [63:0] value);
  chk.note($sformatf("load time %0d ns", value));
  sync_time_command(REG_LOAD_LO, value);
endtask

task automatic sync_step(logic signed [63:0] delta);
  sync_model.advance(tb_if.cycle);
  chk.note($sformatf("step time %0d ns by %0d ns, pending SYNC0 target %0d ns and SYNC1 target %0d ns ahead",
                     sync_now(), delta,
                     sync_model.running[0] ? $signed(sync_model.rise_target[0] - sync_now()) : 0,
                     sync_model.running[1] ? $signed(sync_model.rise_target[1] - sync_now()) : 0));
  sync_time_command(REG_STEP_LO, delta);
endtask

// Wait until the time of the current clock has reached t ns
task automatic sync_wait_until(logic [63:0] t);
  longint unsigned target_edge;
  target_edge = sync_time.first_at_least({t, 32'h0}, tb_if.cycle + 1);
  if (target_edge > tb_if.cycle + 1) clk_rst.before_edge(target_edge);
endtask

task automatic sync_wait_ns(longint unsigned ns);
  clk_rst.clocks(int'((ns * 8) / 15) + 1);
endtask

// Configure the shadow set
task automatic sync_configure(logic [63:0] start, logic [31:0] cycle, logic [31:0] width,
                              logic [31:0] shift = 0, logic [31:0] div = 1);
  chk.note($sformatf("configure start %0d ns (%0d ns ahead), cycle %0d, width %0d, shift %0d, N %0d",
                     start, $signed(start - sync_now()), cycle, width, shift, div));
  sync_write_start(start);
  sync_write(REG_SYNC0_CYCLE, cycle);
  sync_write(REG_SYNC0_WIDTH, width);
  sync_write(REG_SYNC1_SHIFT, shift);
  sync_write(REG_SYNC1_DIV, div);
endtask

task automatic sync_activate(logic [1:0] mode, bit act1 = 1'b0);
  chk.note($sformatf("activate mode %0d, SYNC1 %0d", mode, act1));
  sync_write(REG_SYNC_CTRL, {28'h0, mode, act1, 1'b1});
endtask

task automatic sync_stop();
  sync_write(REG_SYNC_CTRL, 32'h0);
endtask

// Compare recorded output changes with the model up to two clocks ago
function automatic void sync_compare(string what);
  longint unsigned limit;
  limit = tb_if.cycle - 2;
  sync_model.advance(limit);
  for (int n = 0; n < 2; n++) begin
    while ((sync_model.changes[n].size() != 0 && sync_model.changes[n][0].edge_num <= limit) ||
           (sync_rec.edges[n].size() != 0 && sync_rec.edges[n][0].edge_num <= limit)) begin
      odc_sync_change_t expected;
      odc_sync_edge_t   seen;
      bit               have_expected;
      bit               have_seen;
      have_expected = sync_model.changes[n].size() != 0 &&
                      sync_model.changes[n][0].edge_num <= limit;
      have_seen = sync_rec.edges[n].size() != 0 && sync_rec.edges[n][0].edge_num <= limit;
      if (have_expected) expected = sync_model.changes[n][0];
      if (have_seen) seen = sync_rec.edges[n][0];

      // Pair changes that sit within a few clocks, report the rest alone
      if (have_expected && have_seen && expected.level == seen.level &&
          (seen.edge_num + 64 > expected.edge_num) && (expected.edge_num + 64 > seen.edge_num)) begin
        void'(sync_model.take_change(n));
        void'(sync_rec.edges[n].pop_front());
        sync_compared[n]++;
        chk.check(seen.edge_num == expected.edge_num &&
                  (!expected.fine_known || seen.fine == expected.fine),
                  $sformatf("%s: SYNC%0d %s at edge %0d code %0d, expected edge %0d code %0d%s (target %0d ns, clock times %0d and %0d ns)",
                            what, n, seen.level ? "rise" : "fall", seen.edge_num, seen.fine,
                            expected.edge_num, expected.fine,
                            expected.fine_known ? "" : " (code free)", expected.target,
                            sync_ns(expected.edge_num), sync_ns(seen.edge_num)));
        if (expected.placed) sync_check_placement(n, seen, expected.target, what);
      end else if (have_expected && (!have_seen || expected.edge_num <= seen.edge_num)) begin
        void'(sync_model.take_change(n));
        chk.check(1'b0, $sformatf("%s: SYNC%0d %s expected at edge %0d (target %0d ns) is missing",
                                  what, n, expected.level ? "rise" : "fall", expected.edge_num,
                                  expected.target));
      end else begin
        void'(sync_rec.edges[n].pop_front());
        chk.check(1'b0, $sformatf("%s: SYNC%0d %s at edge %0d (time %0d ns) was not expected",
                                  what, n, seen.level ? "rise" : "fall", seen.edge_num,
                                  sync_ns(seen.edge_num)));
      end
    end
  end
  chk.check(sync_rec.unknown_count == 0,
            $sformatf("%s: SYNC outputs unknown in %0d samples", what, sync_rec.unknown_count));
  sync_rec.unknown_count = 0;
endfunction

// Pin edge within one fine step of its target, or within a tick past it without fine codes
function automatic void sync_check_placement(int n, odc_sync_edge_t seen, logic [63:0] target,
                                             string what);
  logic [95:0]        pin;
  logic signed [95:0] error;
  longint             error_units;
  pin = sync_delay.pin_time(sync_time.at(seen.edge_num), seen.fine);
  error = $signed(pin - {target, 32'h0});
  error_units = longint'(error >>> 24);
  sync_placed_checked++;
  if (FINE_EN)
    chk.check(error_units >= -FINE_STEP_TS && error_units <= FINE_STEP_TS,
              $sformatf("%s: SYNC%0d pin edge %0d/256 ns from target %0d ns, more than a step",
                        what, n, error_units, target));
  else
    chk.check(error_units >= 0 && error_units < TICK_TS,
              $sformatf("%s: SYNC%0d edge %0d/256 ns from target %0d ns, not within a tick after it",
                        what, n, error_units, target));
endfunction

// Status and control read back against the model
task automatic sync_check_status(string what, bit check_next = 1'b0, bit check_next1 = 1'b0);
  logic [31:0] data;
  logic        err;

  // Let a check job that a step, an activation or a hit raised finish first
  clk_rst.clocks(SEQ_BUDGET + 4);
  sync_model.advance(tb_if.cycle);
  if (check_next) begin
    while (tb_if.cycle < sync_model.last_hit[0] + SEQ_BUDGET + 4 ||
           tb_if.cycle < sync_model.last_hit[1] + SEQ_BUDGET + 4 ||
           !sync_model.quiet(tb_if.cycle + 1, tb_if.cycle + 24)) begin
      clk_rst.clocks(8);
      sync_model.advance(tb_if.cycle);
    end
  end
  // A read on the path in clock p sees what the clocks before p have done
  apb.read(REG_SYNC_STATUS, data, err);
  sync_model.advance(apb.last.done_edge - 2);
  chk.check_eq($sformatf("%s: SYNC_STATUS", what), data & sync_model.status_care(),
               sync_model.status_value() & sync_model.status_care());
  if (sync_model.start_or_late0)
    chk.check(data[8] ^ data[10], $sformatf(
              "%s: one of START_LATE and LATE0 after a step in the activation check (0x%0h)",
              what, data));
  apb.read(REG_SYNC_CTRL, data, err);
  sync_model.advance(apb.last.done_edge - 2);
  chk.check_eq($sformatf("%s: SYNC_CTRL", what), data, sync_model.control_value());
  if (check_next) begin
    logic [63:0] next;
    apb.read64(REG_SYNC0_NEXT_LO, next, err);
    chk.check_eq($sformatf("%s: SYNC0_NEXT", what), next, sync_model.next_reg[0]);
    if (check_next1) begin
      apb.read64(REG_SYNC1_NEXT_LO, next, err);
      chk.check_eq($sformatf("%s: SYNC1_NEXT", what), next, SYNC1_EN ? sync_model.next_reg[1] : 64'h0);
    end
  end
endtask

// Interrupt status bits of the SYNC sources since the last clear
task automatic sync_check_irq(string what);
  logic [31:0] data;
  logic        err;
  logic [3:0]  expected;
  apb.read(REG_IRQ_STATUS, data, err);
  sync_model.advance(apb.last.done_edge - 1);
  expected = {sync_model.overrun_events != 0, sync_model.err_events != 0,
              sync_model.rise_events[1] != 0, sync_model.rise_events[0] != 0};
  chk.check_eq($sformatf("%s: IRQ_STATUS SYNC bits", what), data[3:0], expected);

  // Count the events up to the clear, which it clears with the ones read, and
  // leave those of its own clock and later set
  apb.write(REG_IRQ_STATUS, 32'h0000_000F, 4'hF, err);
  sync_model.advance(apb.last.done_edge - 1);
  sync_model.overrun_events = 0;
  sync_model.err_events = 0;
  sync_model.rise_events[0] = 0;
  sync_model.rise_events[1] = 0;
endtask

task automatic sync_clear_status();
  sync_write(REG_SYNC_STATUS, 32'h0000_3F00);
endtask

// Close a test: compare, and refuse decisions the specification leaves open
task automatic sync_finish(string what);
  clk_rst.clocks(4);
  sync_compare(what);
  foreach (sync_model.ambiguous_what[i]) chk.note($sformatf("model: %s", sync_model.ambiguous_what[i]));
  chk.check(sync_model.ambiguous == 0,
            $sformatf("%0d model decisions at a specification boundary", sync_model.ambiguous));
  chk.check(sync_compared[0] + sync_compared[1] != 0 || sync_model.rise_events[0] == 0,
            "output changes were compared");
  chk.note($sformatf("compared %0d SYNC0 and %0d SYNC1 changes, %0d placements",
                     sync_compared[0], sync_compared[1], sync_placed_checked));
endtask

// Random start ahead of now, inside or beyond the window
function automatic logic [63:0] sync_start_ahead(int unsigned min_ns, int unsigned max_ns);
  return sync_now() + 64'($urandom_range(max_ns, min_ns));
endfunction

// Random load value: anywhere, near a window wrap, or near a 32-bit wrap
function automatic logic [63:0] sync_random_load();
  logic [63:0] forced;
  if ($value$plusargs("LOAD=%d", forced)) return forced;
  case ($urandom_range(0, 3))
    0: return {1'b0, 31'($urandom), $urandom};
    1: return {1'b0, 31'($urandom), 12'($urandom), 20'hFFFFF - 20'($urandom_range(40000, 0))};
    2: return {1'b0, 31'($urandom), 32'hFFFF_FFFF - 32'($urandom_range(60000, 0))};
    default: return 64'($urandom_range(100000, 0));
  endcase
endfunction

// SYNC0 edge times and codes in cyclic mode over several configurations
task automatic sync_cyclic();
  logic [63:0] narrow_start;
  logic [31:0] data;
  logic        err;
  sync_begin(sync_random_load());
  for (int round = 0; round < 6; round++) begin
    logic [31:0] cycle;
    logic [31:0] width;
    logic [63:0] start;
    case (round)
      0: cycle = 1000;
      1: cycle = 125000 / 16;
      2: cycle = 4000 + 7;
      default: cycle = $urandom_range(20000, 600);
    endcase
    width = $urandom_range(cycle - 256, 8);
    if (round == 3) width = 8;
    if (round == 4) width = cycle - 256;
    start = sync_start_ahead(400, 20000);
    chk.note($sformatf("round %0d: start %0d, cycle %0d, width %0d", round, start, cycle, width));
    sync_configure(start, cycle, width);
    sync_activate(SYNC_CYCLIC);
    if (round == 1) begin
      chk.note("ACT0 written again with another mode while running");
      sync_wait_until(start + cycle / 2);
      sync_write(REG_SYNC_CTRL, {28'h0, SYNC_SINGLE, 1'b0, 1'b1});
      sync_check_status("mode stored while running");
    end
    sync_wait_until(start + 12 * cycle + cycle / 3);
    sync_check_status("cyclic running", 1'b1);
    sync_compare("cyclic");
    sync_stop();
    clk_rst.clocks(4);
    sync_check_status("cyclic stopped");
    if (round == 2) sync_load(sync_random_load());
  end

  chk.note("width written with bits above the 18-bit field");
  narrow_start = sync_start_ahead(1000, 2000);
  sync_configure(narrow_start, 1000, 32'hFFFC_0010);
  apb.read(REG_SYNC0_WIDTH, data, err);
  chk.check_eq("SYNC0_WIDTH keeps bits 17 to 0", data, 32'h0000_0010);
  sync_activate(SYNC_CYCLIC);
  sync_wait_until(narrow_start + 5 * 1000 + 100);
  sync_check_status("18-bit width", 1'b1);
  sync_compare("18-bit width");
  sync_stop();
  sync_check_irq("cyclic");
  sync_finish("cyclic");
endtask

// One pulse at the start time, then the output stops
task automatic sync_single();
  sync_begin(sync_random_load());
  for (int round = 0; round < 4; round++) begin
    logic [63:0] start;
    logic [31:0] width;
    logic [31:0] shift;
    width = $urandom_range(3000, 8);
    shift = $urandom_range(5000, 0);
    start = sync_start_ahead(300, 8000);
    chk.note($sformatf("round %0d: start %0d, width %0d, shift %0d", round, start, width, shift));
    sync_configure(start, $urandom_range(1000, 0), width, shift, $urandom_range(4, 1));
    sync_activate(SYNC_SINGLE, round[0]);
    sync_wait_until(start + width + shift + 500);
    sync_check_status("single-shot after the pulse");
    sync_compare("single-shot");
  end
  sync_check_irq("single-shot");
  sync_finish("single-shot");
endtask

// Acknowledged pulses, acknowledges early and late, and overruns
task automatic sync_ack();
  logic [63:0] start;
  logic [31:0] cycle;
  sync_begin(sync_random_load());
  cycle = 3000;
  start = sync_start_ahead(1000, 4000);
  sync_configure(start, cycle, 8);
  sync_activate(SYNC_ACK, 1'b0);
  for (int k = 0; k < 12; k++) begin
    logic [63:0] target;
    target = start + 64'(k) * cycle;
    case (k % 4)
      0, 1: begin
        // Acknowledge in the middle of the pulse
        sync_wait_until(target + $urandom_range(cycle / 2, 100));
        sync_write(REG_SYNC_CMD, 32'h2);
      end
      2: begin
        // Acknowledge twice, the second while low
        sync_wait_until(target + 300);
        sync_write(REG_SYNC_CMD, 32'h2);
        sync_write(REG_SYNC_CMD, 32'h2);
      end
      default: begin
        // No acknowledge: the next target is an overrun
        sync_wait_until(target + 200);
      end
    endcase
  end
  sync_wait_until(start + 13 * cycle);
  sync_check_status("acknowledged");
  sync_compare("acknowledged");
  sync_clear_status();
  sync_check_status("acknowledged, status cleared");

  chk.note("acknowledge one clock before the compare clock, then in it");
  for (int k = 0; k < 4; k++) begin
    longint unsigned hit;
    sync_wait_ns(cycle / 2);
    sync_model.advance(tb_if.cycle);
    hit = sync_model.next_hit(0);
    chk.check(hit > tb_if.cycle + 8, "next compare clock ahead");
    sync_ack_at(hit - ((k % 2 == 0) ? 1 : 0), 32'h2);
    sync_wait_ns(cycle / 3);
    sync_write(REG_SYNC_CMD, 32'h2);
  end
  sync_compare("acknowledge at the compare clock");
  sync_check_status("acknowledge at the compare clock");

  chk.note("UPDATE and ACK0 in one write");
  sync_write(REG_SYNC0_CYCLE, 2600);
  sync_wait_ns(cycle / 2);
  sync_write(REG_SYNC_CMD, 32'h3);
  sync_wait_ns(cycle);
  sync_write(REG_SYNC_CMD, 32'h2);
  sync_wait_ns(2 * cycle);
  sync_write(REG_SYNC_CMD, 32'h2);
  sync_compare("update with acknowledge");
  sync_check_status("update with acknowledge");
  sync_stop();

  if (SYNC1_EN) begin
    chk.note("SYNC0 and SYNC1 acknowledged, SYNC1 with its own ACK1");
    start = sync_start_ahead(1000, 2000);
    sync_configure(start, cycle, 8, 1200, 1);
    sync_activate(SYNC_ACK, 1'b1);
    for (int k = 0; k < 8; k++) begin
      logic [63:0] target;
      target = start + 64'(k) * cycle;
      sync_wait_until(target + 600);
      if (k % 3 != 2) sync_write(REG_SYNC_CMD, 32'h2);
      sync_wait_until(target + 1200 + 600);
      if (k % 4 != 1) sync_write(REG_SYNC_CMD, 32'h4);
      if (k == 6) sync_write(REG_SYNC_CMD, 32'h6);
    end
    sync_compare("acknowledged SYNC1");
    sync_check_status("acknowledged SYNC1");
    sync_write(REG_SYNC_CMD, 32'h6);
    sync_stop();
  end
  sync_check_irq("acknowledged");
  sync_finish("acknowledged");
endtask

// Command write whose register-path clock ends at a given edge
task automatic sync_ack_at(longint unsigned path_edge, logic [31:0] value);
  clk_rst.before_edge(path_edge - 1);
  sync_write(REG_SYNC_CMD, value);
  chk.check_eq("command on the path at the planned edge", apb.last.done_edge - 1, path_edge);
endtask

// A start rewritten during activation keeps the copied value
task automatic sync_start_rewrite();
  logic [63:0] start;
  logic [63:0] other;
  sync_begin(sync_random_load());
  start = sync_start_ahead(2000, 5000);
  other = start + 777;
  sync_configure(start, 2000, 500);
  sync_activate(SYNC_CYCLIC);
  chk.note("rewrite the start while the activation check is in flight");
  sync_write_start(other);
  sync_wait_until(start + 4 * 2000 + 100);
  sync_compare("start rewritten during activation");
  sync_stop();
  chk.note("next activation takes the rewritten start");
  other = sync_start_ahead(1500, 3000);
  sync_write_start(other);
  sync_activate(SYNC_CYCLIC);
  sync_write(REG_SYNC0_START_LO, 32'h0);
  sync_write(REG_SYNC0_START_HI, 32'h0);
  sync_model.write(REG_SYNC0_START_LO, 64'h0, 8'hFF, apb.last.done_edge - 1);
  sync_wait_until(other + 3 * 2000 + 100);
  sync_compare("rewritten start");
  sync_check_status("rewritten start");
  sync_stop();

  chk.note("stop and activate again right after an activation");
  other = sync_start_ahead(2500, 3000);
  sync_write_start(other);
  sync_activate(SYNC_CYCLIC);
  sync_write_start(other + 1234);
  sync_stop();
  sync_activate(SYNC_CYCLIC);
  sync_wait_until(other + 1234 + 3 * 2000 + 100);
  sync_compare("activation right after an activation");
  sync_check_status("activation right after an activation");
  sync_stop();
  sync_check_irq("start rewrite");
  sync_finish("start rewrite");
endtask

// A start in the past or inside the guard interval is refused
task automatic sync_start_past();
  logic [63:0] start;
  sync_begin(sync_random_load() + 64'd1_000_000);
  start = sync_now() - 64'($urandom_range(100000, 1));
  sync_configure(start, 2000, 500);
  sync_activate(SYNC_CYCLIC);
  sync_wait_ns(5000);
  sync_check_status("start in the past");
  sync_check_irq("start in the past");
  chk.note("start inside the guard interval");
  sync_clear_status();
  start = sync_now() + 100;
  sync_write_start(start);
  sync_activate(SYNC_CYCLIC);
  sync_wait_ns(5000);
  sync_check_status("start inside the guard");
  chk.note("a start far in the past, across the sign of the window");
  sync_clear_status();
  sync_write_start(sync_now() - 64'd700_000);
  sync_activate(SYNC_CYCLIC);
  sync_wait_ns(3000);
  sync_check_status("start 700 us in the past");
  chk.note("a good start after the refusals");
  sync_clear_status();
  start = sync_start_ahead(1000, 2000);
  sync_write_start(start);
  sync_activate(SYNC_CYCLIC);
  sync_wait_until(start + 3 * 2000 + 100);
  sync_check_status("good start");
  sync_stop();
  sync_check_irq("start past");
  sync_finish("start past");
endtask

// Steps inside and beyond the window never fire a stale compare
task automatic sync_steps();
  logic [63:0] start;
  logic [31:0] cycle;
  logic [63:0] target;
  cycle = 20000;
  sync_begin(sync_random_load());
  start = sync_start_ahead(5000, 8000);
  sync_configure(start, cycle, 3000, 2500, 1);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + cycle + 500);

  chk.note("forward step inside the window, target still ahead");
  target = start + 2 * cycle;
  sync_wait_until(target - 12000);
  sync_step(64'sd5000);
  sync_wait_until(target + 8000);
  sync_compare("forward step in the window");

  chk.note("backward step inside the window");
  target = target + cycle;
  sync_wait_until(target - 9000);
  sync_step(-64'sd7000);
  sync_wait_until(target + 8000);
  sync_compare("backward step in the window");

  chk.note("step in the middle of a pulse");
  target = target + cycle;
  sync_wait_until(target + 1000);
  sync_step(-64'sd300);
  sync_wait_until(target + 2 * cycle + 100);
  sync_compare("step in a pulse");

  chk.note("backward step beyond the window");
  target = target + 2 * cycle;
  sync_wait_until(target - 4000);
  sync_step(-64'sd600000);
  sync_wait_until(target + cycle + 100);
  sync_compare("backward step beyond the window");
  sync_check_status("after a backward step beyond the window");

  chk.note("forward step past the target: late");
  target = target + cycle;
  sync_wait_until(target - 10000);
  sync_step(64'sd20000);
  sync_wait_ns(cycle * 2);
  sync_compare("forward step past the target");
  sync_check_status("late after a forward step");
  sync_check_irq("steps, first part");

  chk.note("forward step beyond the window");
  sync_clear_status();
  start = sync_start_ahead(3000, 4000);
  sync_write_start(start);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + 500);
  sync_step(64'sd600000);
  sync_wait_ns(cycle * 2);
  sync_compare("forward step beyond the window");
  sync_check_status("late after a forward step beyond the window");

  chk.note("step of the SYNC1 target only past its guard");
  sync_clear_status();
  start = sync_start_ahead(3000, 4000);
  sync_write_start(start);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + 500);
  sync_step(64'sd2800);
  sync_wait_ns(cycle * 2);
  sync_compare("step past the SYNC1 target");
  sync_check_status("after a step past the SYNC1 target");

  chk.note("load of the time while both outputs run");
  sync_stop();
  sync_clear_status();
  start = sync_start_ahead(3000, 4000);
  sync_write_start(start);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + cycle / 2);
  sync_load(start + cycle - 6000);
  sync_wait_ns(cycle * 2);
  sync_compare("load while running");
  sync_check_status("after a load");
  sync_stop();
  sync_check_irq("steps");
  sync_finish("steps");
endtask

// Update at the cycle boundary, and a refused update
task automatic sync_update();
  logic [63:0] start;
  logic [63:0] target;
  sync_begin(sync_random_load());
  start = sync_start_ahead(2000, 4000);
  sync_configure(start, 5000, 1000, 0, 1);
  chk.note("UPDATE while SYNC0 is off marks nothing");
  sync_write(REG_SYNC_CMD, 32'h1);
  sync_check_status("update while off");
  start = sync_start_ahead(2000, 4000);
  sync_write_start(start);
  sync_activate(SYNC_CYCLIC, 1'b0);
  sync_wait_until(start + 5000 + 2000);
  chk.note("new cycle and width in the shadows, then UPDATE");
  sync_write(REG_SYNC0_CYCLE, 3333);
  sync_write(REG_SYNC0_WIDTH, 2000);
  sync_write(REG_SYNC_CMD, 32'h1);
  sync_check_status("update pending");
  sync_wait_until(start + 4 * 5000);
  sync_compare("update");
  sync_check_status("update applied");

  chk.note("UPDATE in the compare clock of a target applies at the following one");
  begin
    longint unsigned hit;
    sync_write(REG_SYNC0_CYCLE, 4100);
    sync_write(REG_SYNC0_WIDTH, 1500);
    sync_model.advance(tb_if.cycle);
    hit = sync_model.next_hit(0);
    while (hit < tb_if.cycle + 8 || sync_model.phase[0] != odc_sync_model::WAIT_RISE) begin
      clk_rst.clocks(50);
      sync_model.advance(tb_if.cycle);
      hit = sync_model.next_hit(0);
    end
    sync_ack_at(hit, 32'h1);
    sync_wait_ns(3 * 4100);
    sync_compare("update in the compare clock");
    sync_check_status("update in the compare clock");
    sync_write(REG_SYNC0_CYCLE, 3333);
    sync_write(REG_SYNC0_WIDTH, 2000);
    sync_model.advance(tb_if.cycle);
    hit = sync_model.next_hit(0);
    while (hit < tb_if.cycle + 8 || sync_model.phase[0] != odc_sync_model::WAIT_RISE) begin
      clk_rst.clocks(50);
      sync_model.advance(tb_if.cycle);
      hit = sync_model.next_hit(0);
    end
    sync_ack_at(hit - 1, 32'h1);
    sync_wait_ns(3 * 4100);
    sync_compare("update one clock before the compare clock");
  end

  chk.note("refused update keeps the old settings");
  sync_write(REG_SYNC0_CYCLE, 100);
  sync_write(REG_SYNC_CMD, 32'h1);
  sync_wait_ns(3 * 3333);
  sync_compare("refused update");
  sync_check_status("update refused");
  sync_clear_status();

  chk.note("update together with a rewritten start");
  sync_write(REG_SYNC0_CYCLE, 2500);
  sync_write(REG_SYNC0_WIDTH, 9);
  sync_write_start(sync_now() + 64'd100);
  sync_write(REG_SYNC_CMD, 32'h1);
  sync_wait_ns(6 * 2500);
  sync_compare("second update");
  sync_check_status("second update");
  sync_stop();
  sync_check_irq("update");
  sync_finish("update");
endtask

// Reset in the middle of a pulse, then an access in the first clock after it
task automatic sync_reset();
  logic [63:0]     start;
  logic [31:0]     data;
  logic            err;
  longint unsigned first;
  sync_begin(sync_random_load());
  start = sync_start_ahead(1000, 2000);
  sync_configure(start, 4000, 2000, 700, 2);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + 4000 + 800);
  chk.check(tb_if.sync0 === 1'b1, "SYNC0 high before the reset");
  sync_model.advance(tb_if.cycle);
  chk.note($sformatf("before reset the model holds SYNC0_NEXT 0x%016h and SYNC1_NEXT 0x%016h",
                     sync_model.next_reg[0], sync_model.next_reg[1]));
  clk_rst.assert_reset();
  sync_model.reset_assert(tb_if.cycle + 1);
  clk_rst.clocks(5);
  clk_rst.release_reset();
  first = tb_if.cycle + 1;
  sync_time.anchor(first, '0);
  sync_model.reset(first);

  chk.note("write in the first clock after reset");
  sync_write(REG_SYNC0_CYCLE, 32'h0000_1234);
  chk.check_eq("setup of the write in the first clock", apb.last.setup_edge, first);
  apb.read(REG_SYNC0_CYCLE, data, err);
  chk.check_eq("SYNC0_CYCLE after the first-clock write", data, 32'h0000_1234);
  apb.read(REG_SYNC0_WIDTH, data, err);
  chk.check_eq("SYNC0_WIDTH after reset", data, 32'h0);
  apb.read(REG_SYNC1_DIV, data, err);
  chk.check_eq("SYNC1_DIV after reset", data, SYNC1_EN ? 32'h1 : 32'h0);
  apb.read(REG_SYNC0_START_LO, data, err);
  chk.check_eq("SYNC0_START_LO after reset", data, 32'h0);
  sync_check_status("after reset", 1'b1, 1'b1);
  sync_wait_ns(20000);
  sync_compare("reset in a pulse");

  chk.note("activation in the first clock after a second reset");
  clk_rst.reset(3);
  first = tb_if.cycle + 1;
  sync_time.anchor(first, '0);
  sync_model.reset(first);
  sync_activate(SYNC_CYCLIC, 1'b0);
  chk.check_eq("setup of the activation in the first clock", apb.last.setup_edge, first);
  sync_check_status("activation of the reset configuration");
  sync_configure(sync_now() + 2000, 1000, 100);
  sync_activate(SYNC_CYCLIC, 1'b0);
  sync_wait_ns(6000);
  sync_check_status("running after reset");
  sync_stop();
  sync_check_irq("reset");
  sync_finish("reset");
endtask

// Writing the offset in force 50 ns before a target leaves the pulse on time
task automatic sync_offset_zero();
  logic [63:0] start;
  apb_result_t result;
  sync_begin(sync_random_load());
  start = sync_start_ahead(2000, 3000);
  sync_configure(start, 5000, 1000);
  sync_activate(SYNC_CYCLIC, 1'b0);
  for (int k = 1; k < 5; k++) begin
    logic [63:0] target;
    target = start + 64'(k) * 5000;
    sync_wait_until(target - 50 - 2 * 2);
    chk.note($sformatf("rewrite OFFSET with zero, target %0d ns ahead", target - sync_now()));
    if (k % 2 == 0) begin
      apb.access(1'b1, REG_OFFSET_LO, 32'h0, 4'hF, result);
      apb.access(1'b1, REG_OFFSET_HI, 32'h0, 4'hF, result);
    end else begin
      apb.access(1'b1, REG_OFFSET_HI, 32'h0, 4'hF, result);
    end
    chk.check(result.completed && result.slverr === 1'b0, "OFFSET write");
    chk.note($sformatf("OFFSET write on the path at %0d ns, target %0d ns",
                       sync_ns(result.done_edge - 1), target));
  end
  sync_wait_until(start + 5 * 5000 + 100);
  sync_compare("zero offset rewrite");
  sync_check_status("zero offset rewrite");

  chk.note("host steps of zero in a pulse and 50 ns before a target");
  for (int k = 6; k < 10; k++) begin
    logic [63:0] target;
    target = start + 64'(k) * 5000;
    if (k % 2 == 0) sync_wait_until(target - 50 - 4 * 2);
    else sync_wait_until(target + 500);
    sync_step(64'sd0);
  end
  sync_wait_until(start + 10 * 5000 + 100);
  sync_compare("zero host steps");
  sync_check_status("zero host steps");
  sync_stop();
  sync_check_irq("zero offset");
  sync_finish("zero offset");
endtask

// SYNC1 as a shift of every SYNC0 target
task automatic sync1_shift();
  sync_begin(sync_random_load());
  for (int round = 0; round < 3; round++) begin
    logic [63:0] start;
    logic [31:0] cycle;
    logic [31:0] width;
    logic [31:0] shift;
    cycle = $urandom_range(12000, 2000);
    width = $urandom_range(600, 8);
    shift = $urandom_range(cycle - width - 352, 1);
    start = sync_start_ahead(500, 3000);
    chk.note($sformatf("round %0d: cycle %0d, width %0d, shift %0d", round, cycle, width, shift));
    sync_configure(start, cycle, width, shift, 1);
    sync_activate(SYNC_CYCLIC, 1'b1);
    sync_wait_until(start + 8 * cycle + 100);
    sync_check_status("shift mode", 1'b1, 1'b1);
    sync_compare("SYNC1 shift");
    sync_stop();
  end

  chk.note("ACT1 written while SYNC0 runs alone is ignored");
  begin
    logic [63:0] start;
    start = sync_start_ahead(1000, 2000);
    sync_configure(start, 4000, 500, 1000, 1);
    sync_activate(SYNC_CYCLIC, 1'b0);
    sync_wait_until(start + 4000 + 2000);
    sync_activate(SYNC_CYCLIC, 1'b1);
    sync_check_status("ACT1 while SYNC0 runs", 1'b1, 1'b1);
    sync_wait_until(start + 5 * 4000 + 100);
    sync_compare("ACT1 while SYNC0 runs");
    sync_stop();

    chk.note("ACT1 cleared in a SYNC1 pulse stops SYNC1 alone");
    start = sync_start_ahead(1000, 2000);
    sync_write_start(start);
    sync_activate(SYNC_CYCLIC, 1'b1);
    sync_wait_until(start + 4000 + 1200);
    sync_activate(SYNC_CYCLIC, 1'b0);
    sync_check_status("ACT1 cleared", 1'b1);
    sync_wait_until(start + 5 * 4000 + 100);
    sync_compare("ACT1 cleared");
    sync_stop();
  end
  sync_check_irq("shift");
  sync_finish("SYNC1 shift");
endtask

// SYNC1 as a multiple of SYNC0, with and without a shift
task automatic sync1_multiple();
  sync_begin(sync_random_load());
  for (int round = 0; round < 3; round++) begin
    logic [63:0] start;
    logic [31:0] cycle;
    logic [31:0] width;
    logic [31:0] shift;
    logic [31:0] div;
    cycle = $urandom_range(4000, 1500);
    width = $urandom_range(400, 8);
    div = round + 2;
    shift = round == 1 ? $urandom_range(cycle - width - 352, 1) : 0;
    start = sync_start_ahead(500, 3000);
    chk.note($sformatf("round %0d: cycle %0d, width %0d, shift %0d, N %0d", round, cycle, width,
                       shift, div));
    sync_configure(start, cycle, width, shift, div);
    sync_activate(SYNC_CYCLIC, 1'b1);
    sync_wait_until(start + 6 * cycle + shift + width + 100);
    sync_check_status("multiple mode", 1'b1, 1'b1);
    sync_wait_until(start + 13 * cycle + 100);
    sync_compare("SYNC1 multiple");
    sync_stop();
  end
  sync_check_irq("multiple");
  sync_finish("SYNC1 multiple");
endtask

// One configuration of the refusal test
typedef struct {
  logic [1:0]  mode;
  bit          act1;
  logic [31:0] cycle;
  logic [31:0] width;
  logic [31:0] shift;
  logic [31:0] div;
  string       what;
} sync_refuse_case_t;

// Refused configurations set CFG_ERR and nothing runs
task automatic sync_refuse();
  sync_refuse_case_t cases[$];
  cases.push_back('{2'd3, 1'b0, 5000, 100, 0, 1, "mode 3"});
  cases.push_back('{SYNC_CYCLIC, 1'b0, 5000, 7, 0, 1, "width 7 ns"});
  cases.push_back('{SYNC_SINGLE, 1'b0, 0, 0, 0, 1, "single-shot width 0"});
  cases.push_back('{SYNC_CYCLIC, 1'b0, 1255, 1000, 0, 1, "cycle below width + 256"});
  cases.push_back('{SYNC_CYCLIC, 1'b0, 1256, 1000, 0, 1, "cycle exactly width + 256"});
  cases.push_back('{SYNC_ACK, 1'b0, 263, 100000, 0, 1, "acknowledged cycle below 264"});
  cases.push_back('{SYNC_ACK, 1'b0, 264, 100000, 0, 1, "acknowledged cycle 264"});
  cases.push_back('{SYNC_ACK, 1'b0, 264, 0, 0, 1, "acknowledged width 0"});
  cases.push_back('{SYNC_CYCLIC, 1'b1, 5000, 100, 0, 0, "SYNC1 divider 0"});
  cases.push_back('{SYNC_CYCLIC, 1'b1, 5000, 100, 4549, 1, "SYNC1 shift past the margin"});
  cases.push_back('{SYNC_CYCLIC, 1'b1, 5000, 100, 4548, 1, "SYNC1 shift at the margin"});
  cases.push_back('{SYNC_CYCLIC, 1'b1, 5000, 100, 4602, 1, "SYNC1 shift 298 ns short of the cycle"});
  cases.push_back('{SYNC_ACK, 1'b1, 5000, 100000, 4641, 1, "acknowledged SYNC1 shift past the margin"});
  cases.push_back('{SYNC_ACK, 1'b1, 5000, 100000, 4640, 1, "acknowledged SYNC1 shift at the margin"});
  cases.push_back('{SYNC_SINGLE, 1'b1, 0, 100, 90000, 1, "single-shot with a long shift"});
  sync_begin(sync_random_load());
  foreach (cases[i]) begin
    logic [63:0] start;
    chk.note($sformatf("configuration: %s", cases[i].what));
    sync_clear_status();
    start = sync_start_ahead(1000, 1500);
    sync_configure(start, cases[i].cycle, cases[i].width, cases[i].shift, cases[i].div);
    sync_activate(cases[i].mode, cases[i].act1);
    sync_check_status(cases[i].what);
    sync_wait_until(start + 3 * cases[i].cycle + cases[i].width + cases[i].shift + 500);
    sync_write(REG_SYNC_CMD, 32'h6);
    sync_compare(cases[i].what);
    sync_stop();
  end
  sync_check_irq("refused configurations");
  sync_finish("refused configurations");
endtask

// Datagram writes to the SYNC registers are ignored
task automatic sync_dg_ignored();
  logic [63:0] start;
  logic [31:0] data;
  logic        err;
  sync_begin(sync_random_load());
  start = sync_start_ahead(20000, 30000);
  sync_configure(start, 3000, 500);

  chk.note("open a frame and write SYNC_CTRL, SYNC0_START and SYNC_CMD by datagram");
  clk_rst.drive_point();
  tb_if.sof_valid = 4'b0001;
  tb_if.sof_phase = '0;
  clk_rst.clocks(1);
  tb_if.sof_valid = '0;
  clk_rst.clocks(SEQ_BUDGET + 2);
  for (int b = 0; b < 8; b++) begin
    tb_if.dg_valid = 1'b1;
    tb_if.dg_write = 1'b1;
    tb_if.dg_read = 1'b0;
    if (b < 4) begin
      tb_if.dg_addr = REG_SYNC_CTRL + 12'(b);
      tb_if.dg_wdata = (b == 0) ? 8'h03 : 8'h00;
    end else begin
      tb_if.dg_addr = REG_SYNC0_START_LO + 12'(b - 4);
      tb_if.dg_wdata = 8'hA5;
    end
    clk_rst.clocks(1);
    tb_if.dg_valid = 1'b0;
    tb_if.dg_write = 1'b0;
    clk_rst.clocks(3);
  end
  clk_rst.clocks(SEQ_BUDGET);
  tb_if.dg_frame_end = 1'b1;
  tb_if.dg_frame_ok = 1'b1;
  clk_rst.clocks(1);
  tb_if.dg_frame_end = 1'b0;
  tb_if.dg_frame_ok = 1'b0;
  clk_rst.clocks(SEQ_BUDGET + 2);

  apb.read(REG_DG_IGNORED, data, err);
  chk.check_eq("DG_IGNORED counts the eight SYNC bytes", data[15:0], 16'd8);
  sync_check_status("after datagram writes");
  apb.read64(REG_SYNC0_START_LO, start, err);
  chk.check_eq("SYNC0_START after datagram writes", start, sync_model.start_shadow);
  sync_wait_ns(40000);
  sync_compare("datagram writes");
  sync_activate(SYNC_CYCLIC, 1'b0);
  sync_check_status("start already past after the datagram writes");
  sync_finish("datagram writes");
endtask

// SYNC1 shift around the largest one the cycle allows
task automatic sync_refuse_sweep();
  logic [31:0] widths[3];
  logic [31:0] cycles[3];
  widths = '{100, 236, 8};
  cycles = '{5000, 2485, 40000};
  sync_begin(sync_random_load());
  foreach (widths[i]) begin
    int unsigned tried;
    int unsigned refused;
    tried = 0;
    refused = 0;

    // Sweep from 40 ns below the largest accepted shift to 60 ns above it
    for (int extra = -40; extra <= 60; extra += 2) begin
      logic [31:0] shift;
      logic [31:0] data;
      logic        err;
      shift = cycles[i] - widths[i] - 352 + 32'(extra);
      sync_clear_status();
      sync_configure(sync_start_ahead(3000, 3500), cycles[i], widths[i], shift, 1);
      sync_activate(SYNC_CYCLIC, 1'b1);
      apb.read(REG_SYNC_STATUS, data, err);
      chk.check_eq($sformatf("CFG_ERR with cycle %0d, width %0d, shift %0d", cycles[i], widths[i],
                             shift), data[9], sync_model.cfg_err);
      tried++;
      if (data[9] === 1'b1) refused++;
      sync_stop();
    end
    chk.note($sformatf("cycle %0d, width %0d: %0d of %0d shifts refused", cycles[i], widths[i],
                       refused, tried));

    // Check that the sweep crosses the margin where SYNC1 is built
    if (SYNC1_EN) chk.check(refused != 0 && refused != tried, "sweep crosses the SYNC1 margin");
  end
  clk_rst.clocks(100);
  sync_finish("shift sweep");
endtask

// SYNC0 period spread at 125 us with the trim at zero
task automatic sync_jitter();
  int unsigned     periods;
  logic [63:0]     start;
  logic [95:0]     last_pin;
  longint          last_period;
  longint          min_period;
  longint          max_period;
  longint          max_change;
  int unsigned     measured;
  bit              have_pin;
  bit              have_period;
  if (!$value$plusargs("PERIODS=%d", periods)) periods = 2000;
  sync_begin(sync_random_load());
  start = sync_start_ahead(2000, 3000);
  sync_configure(start, 125000, 10000);
  sync_activate(SYNC_CYCLIC, 1'b0);
  chk.note($sformatf("%0d periods of 125 us, trim zero: the servo is not in the loop", periods));
  have_pin = 1'b0;
  have_period = 1'b0;
  measured = 0;
  min_period = 0;
  max_period = 0;
  max_change = 0;
  for (int unsigned k = 0; k <= periods; k += 50) begin
    sync_wait_until(start + 64'(k) * 125000 + 20000);

    // Measure rising pin edges before they are compared and dropped
    for (int i = 0; i < sync_rec.edges[0].size(); i++) begin
      logic [95:0] pin;
      if (!sync_rec.edges[0][i].level || sync_rec.edges[0][i].edge_num > tb_if.cycle - 2) continue;
      pin = sync_delay.pin_time(sync_time.at(sync_rec.edges[0][i].edge_num), sync_rec.edges[0][i].fine);
      if (have_pin) begin
        longint period;
        period = longint'((pin - last_pin) >> 24);
        if (have_period) begin
          longint change;
          change = period - last_period;
          if (change < 0) change = -change;
          if (change > max_change) max_change = change;
        end
        if (!have_period || period < min_period) min_period = period;
        if (!have_period || period > max_period) max_period = period;
        last_period = period;
        have_period = 1'b1;
        measured++;
      end
      last_pin = pin;
      have_pin = 1'b1;
    end
    sync_compare("jitter");
    if (k % 500 == 0) chk.note($sformatf("period %0d of %0d", k, periods));
  end
  chk.note($sformatf("%0d periods measured: shortest %0d, longest %0d, largest change %0d (2^-8 ns)",
                     measured, min_period, max_period, max_change));
  chk.check(measured >= periods, $sformatf("%0d of %0d periods measured", measured, periods));
  if (FINE_EN)
    chk.check(max_change <= FINE_STEP_TS,
              $sformatf("consecutive periods differ by %0d, more than one fine step", max_change));
  else
    chk.check(max_change <= TICK_TS,
              $sformatf("consecutive periods differ by %0d, more than one tick", max_change));
  sync_stop();
  sync_finish("jitter");
endtask

// True when a pending target would sit near the guard interval after a step
function automatic bit sync_near_guard(logic [63:0] new_ns);
  logic [63:0] targets[$];
  if (sync_model.running[0])
    targets.push_back(sync_model.phase[0] == odc_sync_model::WAIT_RISE ?
                      sync_model.rise_target[0] : sync_model.next_target[0]);
  if (sync_model.running[1]) begin
    if (sync_model.phase[1] == odc_sync_model::WAIT_RISE) targets.push_back(sync_model.rise_target[1]);
    if (sync_model.sync1_pending) targets.push_back(sync_model.sync1_pending_target);
    foreach (sync_model.sync1_bases[i])
      targets.push_back(sync_model.sync1_bases[i] + {32'h0, sync_model.shift_active});
  end
  foreach (targets[i]) begin
    logic signed [63:0] ahead;
    ahead = $signed(targets[i] - new_ns);
    if (ahead > 64'sd150 && ahead < 64'sd500) return 1'b1;
  end
  return 1'b0;
endfunction

// Random steps of every size while SYNC0 and SYNC1 run
task automatic sync_steps_random();
  logic [63:0] start;
  logic [31:0] cycle;
  int unsigned large_back;
  cycle = 15000;
  large_back = 0;
  sync_begin(sync_random_load());
  start = sync_start_ahead(2000, 4000);
  sync_configure(start, cycle, 2000, 4000, 1);
  sync_activate(SYNC_CYCLIC, 1'b1);
  for (int i = 0; i < 40; i++) begin
    logic signed [63:0] delta;
    longint unsigned    landing;
    logic [95:0]        new_time;
    sync_wait_ns($urandom_range(30000, 1000));
    sync_model.advance(tb_if.cycle);
    if (!sync_model.running[0]) begin
      sync_compare("random steps");
      sync_check_status("stopped by a step");
      sync_clear_status();
      start = sync_start_ahead(2000, 20000);
      sync_write_start(start);
      sync_activate(SYNC_CYCLIC, 1'b1);
      continue;
    end
    case ($urandom_range(0, 5))
      0, 1: delta = 64'($urandom_range(5000, 1));
      2: delta = -64'($urandom_range(5000, 1));
      3: delta = 64'($urandom_range(100000, 10000));
      4: delta = -64'($urandom_range(100000, 10000));
      default: begin
        if (large_back < 2 && $urandom_range(0, 1)) begin
          delta = -64'($urandom_range(700000, 530000));
          large_back++;
        end else begin
          delta = 64'($urandom_range(700000, 530000));
        end
      end
    endcase

    // Keep clear of planned edges and of the guard boundary
    while (!sync_model.quiet(tb_if.cycle + 1, tb_if.cycle + 24)) begin
      clk_rst.clocks(16);
      sync_model.advance(tb_if.cycle);
    end
    landing = tb_if.cycle + 9;
    new_time = sync_time.at(landing - 1) + odc_sync_timeline::tick() + {delta, 32'h0};
    if (sync_near_guard(new_time[95:32])) delta = delta + 64'sd1000;
    sync_step(delta);
    if (i % 8 == 7) begin
      sync_compare("random steps");
      sync_check_status("random steps");
    end
  end
  sync_wait_ns(2 * cycle);
  sync_compare("random steps");
  sync_stop();
  sync_check_irq("random steps");
  sync_finish("random steps");
endtask

// Targets beyond the window: a far start and a cycle longer than the window
task automatic sync_window();
  logic [63:0] start;
  sync_begin(sync_random_load());
  start = sync_start_ahead(700000, 800000);
  chk.note($sformatf("start %0d ns ahead, cycle 600 us", start - sync_now()));
  sync_configure(start, 600000, 5000, 250000, 1);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + 2 * 600000 + 260000);
  sync_compare("beyond the window");
  sync_check_status("beyond the window", 1'b1);
  sync_stop();
  sync_check_irq("window");
  sync_finish("window");
endtask

// IRQ_SYNC0 rises o_irq two clocks after the clock that follows the edge
task automatic sync_irq();
  logic [63:0]     start;
  longint unsigned irq_rises[$];
  longint unsigned sync_rises[$];
  logic            err;
  sync_begin(sync_random_load());
  apb.write(REG_IRQ_ENABLE, 32'h0000_0001, 4'hF, err);
  start = sync_start_ahead(1000, 2000);
  sync_configure(start, 4000, 700);
  fork
    begin : watch
      logic irq_last;
      logic sync_last;
      irq_last = 1'b0;
      sync_last = 1'b0;
      forever begin
        @(negedge clk);
        if (tb_if.irq === 1'b1 && irq_last !== 1'b1) irq_rises.push_back(tb_if.cycle);
        if (tb_if.sync0 === 1'b1 && sync_last !== 1'b1) sync_rises.push_back(tb_if.cycle);
        irq_last = tb_if.irq;
        sync_last = tb_if.sync0;
      end
    end
  join_none
  sync_activate(SYNC_CYCLIC, 1'b0);
  for (int k = 0; k < 8; k++) begin
    sync_wait_until(start + 64'(k) * 4000 + 2000);
    chk.check(tb_if.irq === 1'b1, $sformatf("o_irq high after pulse %0d", k));
    apb.write(REG_IRQ_STATUS, 32'h0000_0001, 4'hF, err);
    clk_rst.clocks(1);
    chk.check(tb_if.irq === 1'b0, $sformatf("o_irq low after the clear of pulse %0d", k));
  end
  disable watch;
  chk.check_eq("o_irq rises", irq_rises.size(), sync_rises.size());
  foreach (sync_rises[i])
    if (i < irq_rises.size())
      chk.check_eq($sformatf("o_irq rise after SYNC0 rise at edge %0d", sync_rises[i]),
                   irq_rises[i], sync_rises[i] + 2);
  sync_compare("irq");
  sync_stop();
  sync_finish("irq");
endtask

// Steps of fixed sizes at fixed phases of the cycle, each from a fresh activation
task automatic sync_step_matrix();
  logic signed [63:0] deltas[$];
  int                 phases[$];
  logic [31:0]        cycle;
  cycle = 15000;
  deltas = '{64'sd1000, 64'sd3000, 64'sd12000, 64'sd83968, 64'sd300000, 64'sd600000,
             -64'sd5000, -64'sd83968, -64'sd600000};
  // Phase in ns from the first SYNC0 target: before it, in the SYNC0 pulse, between the
  // pulses, in the SYNC1 pulse and after it
  phases = '{-5000, 1000, 2317, 5000, 9000};
  sync_begin(sync_random_load());
  foreach (deltas[d]) begin
    foreach (phases[p]) begin
      logic [63:0] start;
      if (deltas[d] == -64'sd600000 && p % 2 == 1) continue;
      chk.note($sformatf("step %0d ns at phase %0d ns", deltas[d], phases[p]));
      sync_clear_status();
      start = sync_start_ahead(6000, 6500);
      sync_configure(start, cycle, 2000, 4000, 1);
      sync_activate(SYNC_CYCLIC, 1'b1);
      sync_wait_until(start + 64'(phases[p]));
      sync_step(deltas[d]);
      if (deltas[d] < 0) sync_wait_ns(64'(-deltas[d]) + 2 * cycle);
      else sync_wait_ns(2 * cycle);
      sync_compare($sformatf("step %0d at phase %0d", deltas[d], phases[p]));
      sync_check_status($sformatf("step %0d at phase %0d", deltas[d], phases[p]));
      sync_stop();
      clk_rst.clocks(50);
      sync_compare("stop");
    end
  end
  sync_check_irq("step matrix");
  sync_finish("step matrix");
endtask

// A step that makes SYNC0 late while the SYNC1 target is not, then a new activation
task automatic sync_step_restart();
  logic [63:0] start;
  logic [31:0] cycle;
  cycle = 15000;
  sync_begin(sync_random_load());
  for (int round = 0; round < 4; round++) begin
    sync_clear_status();
    start = sync_start_ahead(3000, 4000);
    sync_configure(start, cycle, 2000, 4000, 1);
    sync_activate(SYNC_CYCLIC, 1'b1);
    if (round >= 2) begin
      chk.note("step back in the SYNC0 pulse first");
      sync_wait_until(start + 731);
      sync_step(-64'sd1610);
    end
    sync_wait_until(start + cycle - 2662);
    sync_step(64'sd2860);
    sync_wait_ns(round == 0 ? cycle : round == 1 ? 8000 : round == 2 ? 3000 : 200);
    sync_compare("SYNC0 late, SYNC1 not");
    sync_check_status("SYNC0 late, SYNC1 not");
    chk.note("activate again and step past both targets");
    sync_clear_status();
    start = sync_start_ahead(3000, 4000);
    sync_write_start(start);
    sync_activate(SYNC_CYCLIC, 1'b1);
    sync_wait_until(start + 2317 + round * 1000);
    sync_step(64'sd83968);
    sync_wait_ns(2 * cycle);
    sync_compare("step after a new activation");
    sync_check_status("step after a new activation");
    sync_stop();
  end
  sync_check_irq("step restart");
  sync_finish("step restart");
endtask

// Two steps in one wait for the same targets: the second makes them late
task automatic sync_step_twice();
  logic signed [63:0] first[4];
  logic signed [63:0] second[4];
  int                 gap[4];
  logic [31:0]        cycle;
  cycle = 15000;
  first = '{-64'sd2599, 64'sd4803, -64'sd1610, 64'sd1000};
  gap = '{9400, 6000, 2000, 3000};
  second = '{64'sd2373, 64'sd22994, 64'sd12000, 64'sd8000};
  sync_begin(sync_random_load());
  foreach (first[i]) begin
    logic [63:0] start;
    sync_clear_status();
    start = sync_start_ahead(12000, 12500);
    sync_configure(start, cycle, 2000, 4000, 1);
    sync_activate(SYNC_CYCLIC, 1'b1);
    sync_wait_until(start - 9000);
    sync_step(first[i]);
    sync_wait_ns(gap[i]);
    sync_step(second[i]);
    sync_wait_ns(2 * cycle);
    sync_compare("two steps");
    sync_check_status("two steps");
    sync_stop();
  end
  sync_check_irq("two steps");
  sync_finish("two steps");
endtask

// Random activations, modes, updates, acknowledges and steps against the model
task automatic sync_random();
  int unsigned ops;
  logic [1:0]  mode;
  bit          with_sync1;
  if (!$value$plusargs("OPS=%d", ops)) ops = 300;
  sync_begin(sync_random_load());
  mode = SYNC_CYCLIC;
  with_sync1 = 1'b0;
  for (int unsigned op = 0; op < ops; op++) begin
    int unsigned kind;
    if (op % 50 == 0) chk.note($sformatf("operation %0d of %0d", op, ops));
    sync_wait_ns($urandom_range(6000, 100));
    sync_model.advance(tb_if.cycle);
    while (!sync_model.quiet(tb_if.cycle + 1, tb_if.cycle + 24)) begin
      clk_rst.clocks(8);
      sync_model.advance(tb_if.cycle);
    end
    kind = $urandom_range(0, 99);
    if (!sync_model.running[0] || kind < 8) begin
      logic [31:0] cycle;
      logic [31:0] width;
      logic [31:0] shift;
      logic [31:0] div;
      logic [63:0] start;
      mode = ($urandom_range(0, 3) == 0) ? SYNC_ACK : ($urandom_range(0, 5) == 0) ? SYNC_SINGLE :
             SYNC_CYCLIC;
      with_sync1 = $urandom_range(0, 1);
      cycle = $urandom_range(9000, 1200);
      width = $urandom_range(cycle / 3, 8);
      shift = $urandom_range(cycle - width - 352, 0);
      div = $urandom_range(3, 1);
      start = sync_start_ahead(800, 12000);
      if (sync_model.running[0] || sync_model.running[1]) sync_stop();
      sync_clear_status();
      sync_configure(start, cycle, width, shift, div);
      sync_activate(mode, with_sync1);
    end else if (kind < 30 && mode == SYNC_ACK) begin
      sync_write(REG_SYNC_CMD, {29'h0, 1'b1, 1'b1, 1'b0});
    end else if (kind < 45 && !sync_model.running[1] && mode != SYNC_SINGLE) begin
      logic [31:0] cycle;
      // Keep the new cycle longer than the pulse that still has the old width
      cycle = $urandom_range(9000, 32'(sync_model.width_active) + 256);
      sync_write(REG_SYNC0_CYCLE, cycle);
      sync_write(REG_SYNC0_WIDTH, $urandom_range(cycle / 2, 8));
      sync_write(REG_SYNC_CMD, 32'h1);
    end else if (kind < 65) begin
      logic signed [63:0] delta;
      longint unsigned    landing;
      logic [95:0]        new_time;
      delta = $urandom_range(1, 0) ? 64'($urandom_range(6000, 1)) : -64'($urandom_range(6000, 1));
      landing = tb_if.cycle + 9;
      new_time = sync_time.at(landing - 1) + odc_sync_timeline::tick() + {delta, 32'h0};
      if (sync_near_guard(new_time[95:32])) delta = delta + 64'sd1000;
      sync_step(delta);
    end else if (kind < 70) begin
      sync_check_status("random operations");
    end else if (kind < 73) begin
      sync_stop();
    end
    if (op % 20 == 19) sync_compare("random operations");
  end
  sync_wait_ns(20000);
  sync_compare("random operations");
  sync_check_status("random operations");
  sync_stop();
  sync_check_irq("random operations");
  sync_finish("random operations");
endtask

// 1 ms cycle with targets 10 ns after a change of ns[19], of ns[18] alone, and
// a start there: each is beyond the window when computed and must be armed
// by the re-check that follows the previous change of ns[18]
task automatic sync_window_edge();
  logic [63:0] boundary;
  logic [63:0] start;
  logic [63:0] first;
  logic [63:0] second;
  sync_begin(sync_random_load());
  for (int c = 0; c < 3; c++) begin
    logic [63:0] block;
    block = (sync_now() + 64'd1_700_000) >> 18;
    block = block + 1;
    if (c == 0 && block[0]) block = block + 1;
    if (c != 0 && !block[0]) block = block + 1;
    boundary = block << 18;
    if (c == 2) begin
      boundary = boundary - 64'd1_048_576;
      start = boundary + 64'd10;
    end else begin
      start = boundary + 64'd10 - 64'd1_000_000;
    end
    first = start + 64'd1_000_000;
    second = first + 64'd1_000_000;
    chk.note($sformatf("case %0d: target %0d ns, 10 ns after a change of ns[%0d]", c,
                       c == 2 ? start : first, c == 0 ? 19 : 18));
    chk.check(boundary[17:0] == 0 && boundary[18] == (c != 0),
              $sformatf("case %0d: boundary %0d ns on the intended bit", c, boundary));
    sync_configure(start, 1_000_000, 5000);
    sync_activate(SYNC_CYCLIC, 1'b0);
    sync_wait_until((c == 2 ? first : second) + 20000);
    sync_compare($sformatf("window edge case %0d", c));
    sync_check_status($sformatf("window edge case %0d", c), 1'b1);
    sync_stop();
    sync_clear_status();
  end
  sync_check_irq("window edge");
  sync_finish("window edge");
endtask

// Step whose strobe is in the clock that ends at edge landing: the low word is
// staged first, and the high word is on the path three clocks before
task automatic sync_step_at(longint unsigned landing, logic signed [63:0] delta,
                            bit low_staged = 1'b0);
  apb_result_t result;
  if (!low_staged) begin
    apb.access(1'b1, REG_STEP_LO, delta[31:0], 4'hF, result);
    sync_check_path(result);
  end
  clk_rst.before_edge(landing - 4);
  apb.access(1'b1, REG_STEP_HI, delta[63:32], 4'hF, result);
  sync_check_path(result);
  chk.check_eq("step lands at the planned edge", result.done_edge - 1 + 3, landing);
  sync_model.advance(landing - 1);
  sync_time.step_at(landing, delta);
  sync_model.step(landing);
endtask

// SYNC_CTRL and SYNC_STATUS read on the path in the clock that ends at edge
// path_edge, against the model
task automatic sync_check_at(longint unsigned path_edge, string what);
  logic [31:0] data;
  logic        err;
  clk_rst.before_edge(path_edge - 1);
  apb.read(REG_SYNC_CTRL, data, err);
  chk.check_eq({what, ": read on the planned path clock"}, apb.last.done_edge - 1, path_edge);
  sync_model.advance(path_edge - 1);
  chk.check_eq({what, ": SYNC_CTRL"}, data, sync_model.control_value());
endtask

// Points the specification settles for SYNC: single-shot stop, steps around a
// compare hit, deactivation codes, pending updates, updates at a SYNC1 base or
// to a short cycle, steps in the activation check and a start near the guard
task automatic sync_open_points();
  logic [63:0] start;
  logic [31:0] data;
  logic        err;
  sync_begin(sync_random_load());

  chk.note("single-shot: SYNC0 runs until the clock of its falling compare hit");
  for (int d = -1; d <= 1; d++) begin
    longint unsigned hit;
    start = sync_start_ahead(3000, 3500);
    sync_configure(start, 0, 1000);
    sync_activate(SYNC_SINGLE, 1'b0);
    sync_wait_until(start + 300);
    sync_model.advance(tb_if.cycle);
    hit = sync_model.next_hit(0);
    sync_check_at(longint'(hit) + d, $sformatf("single-shot read at the fall hit %s%0d", d < 0 ? "-" : "+",
                                                  d < 0 ? -d : d));
    sync_wait_ns(3000);
    sync_compare("single-shot stop");
    sync_check_status("single-shot stop");
  end

  chk.note("deactivation inside a single-shot pulse and in the clock after its fall hit");
  for (int d = 0; d < 2; d++) begin
    longint unsigned hit;
    start = sync_start_ahead(3000, 3500);
    sync_configure(start, 0, 1000);
    sync_activate(SYNC_SINGLE, 1'b0);
    sync_wait_until(start + 300);
    sync_model.advance(tb_if.cycle);
    hit = sync_model.next_hit(0);
    if (d == 0) sync_stop();
    else sync_ack_stop_at(longint'(hit) + 1);
    sync_wait_ns(3000);
    sync_compare("single-shot deactivation");
    sync_check_status("single-shot deactivation");
  end

  chk.note("steps landing from the clock before a rising hit to two clocks after it");
  for (int d = -1; d <= 2; d++) begin
    for (int dir = 0; dir < 2; dir++) begin
      longint unsigned hit;
      sync_clear_status();
      start = sync_start_ahead(3000, 3500);
      sync_configure(start, 5000, 1000);
      sync_activate(SYNC_CYCLIC, 1'b0);
      sync_model.advance(tb_if.cycle);
      hit = sync_model.next_hit(0);
      chk.note($sformatf("step of %0s100 ns landing at the hit %s%0d", dir ? "-" : "+", d < 0 ? "-" : "+",
                         d < 0 ? -d : d));
      sync_step_at(longint'(hit) + d, dir ? -64'sd100 : 64'sd100);
      sync_wait_ns(12000);
      sync_compare("step at a hit");
      sync_check_status("step at a hit");
      sync_stop();
      clk_rst.clocks(20);
      sync_compare("stop after a step at a hit");
      sync_check_irq("step at a hit");
    end
  end

  chk.note("deactivation in the middle of a cyclic pulse falls with code 0");
  sync_clear_status();
  start = sync_start_ahead(3000, 3500);
  sync_configure(start, 5000, 2000, 700, 1);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + 5000 + 1200);
  sync_stop();
  sync_wait_ns(2000);
  sync_compare("deactivation in a pulse");

  chk.note("a pending update is dropped when SYNC0 stops");
  for (int how = 0; how < 2; how++) begin
    sync_clear_status();
    start = sync_start_ahead(3000, 3500);
    sync_configure(start, 5000, 1000);
    sync_activate(SYNC_CYCLIC, 1'b0);
    sync_wait_until(start + 2000);
    sync_write(REG_SYNC0_CYCLE, 6000);
    sync_write(REG_SYNC_CMD, 32'h1);
    sync_check_status("update pending");
    if (how == 0) sync_stop();
    else sync_step(64'sd20000);
    sync_check_status(how == 0 ? "update after a deactivation" : "update after a late target");
    sync_stop();
    sync_compare("update dropped");
  end

  chk.note("update at a SYNC0 target that is a SYNC1 base");
  sync_clear_status();
  start = sync_start_ahead(3000, 3500);
  sync_configure(start, 10000, 2000, 3000, 1);
  sync_activate(SYNC_CYCLIC, 1'b1);
  sync_wait_until(start + 10000 + 500);
  sync_write(REG_SYNC0_CYCLE, 12000);
  sync_write(REG_SYNC0_WIDTH, 4000);
  sync_write(REG_SYNC1_SHIFT, 1000);
  sync_write(REG_SYNC_CMD, 32'h1);
  sync_wait_until(start + 10000 * 3 + 12000 * 2);
  sync_compare("update at a SYNC1 base");
  sync_check_status("update at a SYNC1 base", 1'b1, 1'b1);
  sync_stop();

  chk.note("step in the activation check");
  for (int d = 6; d <= 36; d += 15) begin
    longint unsigned activation;
    apb_result_t result;
    sync_clear_status();
    start = sync_start_ahead(4000, 4500);
    sync_configure(start, 10000, 1000);
    apb.access(1'b1, REG_STEP_LO, 32'd20000, 4'hF, result);
    sync_activate(SYNC_CYCLIC, 1'b0);
    activation = apb.last.done_edge - 1;
    sync_step_at(activation + d, 64'sd20000, 1'b1);
    sync_wait_ns(20000);
    sync_compare("step in the activation check");
    sync_check_status("step in the activation check");
    sync_stop();
  end

  chk.note("start near the guard interval at activation");
  for (int margin = -10; margin <= 70; margin += 20) begin
    longint unsigned setup;
    logic [95:0] t;
    sync_clear_status();
    setup = tb_if.cycle + 40;
    t = sync_time.at(setup + 1);
    start = t[95:32] + 64'(SYNC_GUARD_NS) + 64'(margin);
    sync_configure(start, 10000, 1000);
    clk_rst.before_edge(setup);
    sync_activate(SYNC_CYCLIC, 1'b0);
    chk.check_eq("activation set up at the planned edge", apb.last.setup_edge, setup);
    clk_rst.clocks(SEQ_BUDGET + 4);
    apb.read(REG_SYNC_STATUS, data, err);
    chk.note($sformatf("start %0d ns past the guard at the write: START_LATE %0b%s", margin,
                       data[8], sync_model.start_free ? " (either is allowed)" : ""));
    if (sync_model.start_free) sync_model.resolve_start(data[8]);
    sync_wait_ns(12000);
    sync_compare("start near the guard");
    sync_check_status("start near the guard");
    sync_stop();
  end
  if (SYNC1_EN) begin
    chk.note("activation while SYNC1 still runs from a single-shot activation");
    for (int when = 0; when < 2; when++) begin
      sync_clear_status();
      start = sync_start_ahead(3000, 3500);
      sync_configure(start, 0, 2000, 3000, 1);
      sync_activate(SYNC_SINGLE, 1'b1);
      sync_wait_until(start + (when ? 64'd3500 : 64'd2600));
      sync_configure(sync_start_ahead(6000, 7000), 7001, 1234, 2345, 1);
      sync_activate(SYNC_CYCLIC, 1'b1);
      sync_wait_ns(40000);
      sync_compare("activation behind a single-shot SYNC1");
      sync_check_status("activation behind a single-shot SYNC1", 1'b1, 1'b1);
      sync_stop();
    end
  end
  sync_check_irq("open points");
  sync_finish("open points");
endtask

// An update to a cycle that leaves no room for the pulses at its own target,
// which keep the active width and shift, is refused
task automatic sync_update_short();
  logic [63:0] start;
  sync_begin(sync_random_load());
  for (int with_sync1 = 0; with_sync1 < 2; with_sync1++) begin
    sync_clear_status();
    start = sync_start_ahead(3000, 3500);
    sync_configure(start, 10000, with_sync1 ? 2000 : 5000, 4000, 1);
    sync_activate(SYNC_CYCLIC, with_sync1[0]);
    sync_wait_until(start + 500);
    sync_write(REG_SYNC0_CYCLE, with_sync1 ? 4000 : 3000);
    sync_write(REG_SYNC0_WIDTH, 100);
    sync_write(REG_SYNC1_SHIFT, 100);
    sync_write(REG_SYNC_CMD, 32'h1);
    sync_wait_until(start + 4 * 10000);
    sync_compare("update to a short cycle");
    sync_check_status("update to a short cycle", 1'b1, 1'b1);
    sync_stop();
  end

  sync_check_irq("update to a short cycle");
  sync_finish("update to a short cycle");
endtask

// Deactivation on the path in the clock that ends at a given edge
task automatic sync_ack_stop_at(longint unsigned path_edge);
  clk_rst.before_edge(path_edge - 1);
  sync_stop();
  chk.check_eq("deactivation on the path at the planned edge", apb.last.done_edge - 1, path_edge);
endtask

// SYNC_STATUS read on the path in the clock that ends at edge path_edge,
// against the model
task automatic sync_status_at(longint unsigned path_edge, string what, output logic [31:0] data);
  logic err;
  clk_rst.before_edge(path_edge - 1);
  apb.read(REG_SYNC_STATUS, data, err);
  chk.check_eq({what, ": read on the planned path clock"}, apb.last.done_edge - 1, path_edge);
  sync_model.advance(path_edge - 1);
  chk.check_eq({what, ": SYNC_STATUS"}, data & sync_model.status_care(),
               sync_model.status_value() & sync_model.status_care());
endtask

// 64-bit SYNC0_NEXT (n = 0) or SYNC1_NEXT with the low word on the path in
// the clock that ends at edge path_edge
task automatic sync_next_at(int n, longint unsigned path_edge, string what);
  logic [63:0] data;
  logic        err;
  logic [11:0] addr;
  addr = n == 0 ? REG_SYNC0_NEXT_LO : REG_SYNC1_NEXT_LO;
  clk_rst.before_edge(path_edge - 1);
  apb.read64(addr, data, err);
  chk.check(err === 1'b0, {what, ": read accepted"});
  sync_model.advance(path_edge);
  chk.check_eq($sformatf("%s: SYNC%0d_NEXT in clock %0d", what, n, path_edge), data,
               (n == 1 && !SYNC1_EN) ? 64'h0 : sync_model.next_at(n, path_edge));
endtask

// UPDATE on the path around the clocks of a single-shot pulse: before the
// rise hit it clears there, from the rise hit to the fall hit it stays set
// after SYNC0 stops, and after the fall hit it is ignored. Then the bit is
// read every free clock until a write with ACT0 clears it.
task automatic sync_pending_single();
  longint unsigned rise_hit;
  longint unsigned fall_hit;
  longint unsigned write_edge;
  logic [63:0]     start;
  logic [31:0]     data;
  int              offsets[$];
  offsets = '{-1, 0, 1, 200, -1, 0, 1};
  foreach (offsets[i]) begin
    bit at_fall;
    longint unsigned path;
    at_fall = i >= 3;
    sync_clear_status();
    start = sync_start_ahead(3000, 3100);
    sync_configure(start, 0, 1000, 0, 1);
    sync_activate(SYNC_SINGLE, 1'b0);
    sync_model.advance(tb_if.cycle);
    rise_hit = sync_model.next_hit(0);
    path = at_fall ? 0 : rise_hit + longint'(offsets[i]);
    if (at_fall) begin
      sync_wait_until(start + 300);
      sync_model.advance(tb_if.cycle);
      fall_hit = sync_model.next_hit(0);
      path = fall_hit + longint'(offsets[i]);
    end
    chk.note($sformatf("single-shot: UPDATE on the path at the %s hit %s%0d", at_fall ? "fall" : "rise",
                       offsets[i] < 0 ? "-" : "+", offsets[i] < 0 ? -offsets[i] : offsets[i]));
    sync_ack_at(path, 32'h1);

    // Read the bit in every third clock up to 300 clocks after the fall
    sync_model.advance(tb_if.cycle);
    if (!at_fall) fall_hit = sync_model.next_hit(0);
    if (at_fall || offsets[i] > 100) fall_hit = fall_hit == 0 ? tb_if.cycle : fall_hit;
    while (tb_if.cycle + 3 < fall_hit + 300) begin
      sync_status_at(tb_if.cycle + 3, "single-shot pending bit", data);
    end
    chk.check(data[0] === 1'b0, "single-shot: SYNC0 stopped");

    // Clear with a write with ACT0: every other round a refused one
    if (i % 2 == 0) begin
      sync_write(REG_SYNC0_WIDTH, 4);
      sync_activate(SYNC_SINGLE, 1'b0);
      write_edge = apb.last.done_edge - 1;
      sync_status_at(write_edge + 3, "after a refused ACT0 write", data);
      chk.check_eq("CFG_ERR of the refused ACT0 write", data[9], 1'b1);
      sync_write(REG_SYNC0_WIDTH, 1000);
    end else begin
      sync_write_start(sync_start_ahead(2000, 2100));
      sync_activate(SYNC_SINGLE, 1'b0);
      write_edge = apb.last.done_edge - 1;
      sync_status_at(write_edge + 3, "after an accepted ACT0 write", data);
    end
    chk.check_eq("pending bit after the ACT0 write", data[2], 1'b0);
    sync_wait_ns(6000);
    sync_compare("single-shot pending");
    sync_stop();
  end
endtask

// An activation with a start in the past stops SYNC0 when its check ends in
// clock L. The test first finds L from ACT0, then writes UPDATE in each clock
// around it: one in L itself stays pending after the stop.
task automatic sync_pending_late();
  longint unsigned activation;
  longint unsigned stop_edge;
  logic [31:0]     data;
  logic            err;
  stop_edge = 0;
  for (int d = 3; d <= 16; d++) begin
    sync_clear_status();
    sync_configure(sync_now() - 64'd5000, 2000, 500, 0, 1);
    clk_rst.clocks(8);
    sync_activate(SYNC_CYCLIC, 1'b0);
    activation = apb.last.done_edge - 1;
    clk_rst.before_edge(activation + longint'(d) - 1);
    apb.read(REG_SYNC_CTRL, data, err);
    chk.check_eq("SYNC_CTRL read on the planned path clock", apb.last.done_edge - 1,
                 activation + longint'(d));
    if (data[0] === 1'b1) stop_edge = longint'(d);
    chk.note($sformatf("start in the past: ACT0 reads %b in clock a+%0d", data[0], d));
    clk_rst.clocks(SEQ_BUDGET + 4);
  end
  chk.check(stop_edge != 0, "ACT0 reads one after the activating write");
  chk.note($sformatf("the late check ends in clock a+%0d", stop_edge));

  for (int d = 3; d <= int'(stop_edge) + 2; d++) begin
    longint unsigned path;
    sync_clear_status();
    sync_write_start(sync_now() - 64'd5000);
    clk_rst.clocks(8);
    sync_activate(SYNC_CYCLIC, 1'b0);
    activation = apb.last.done_edge - 1;
    chk.note($sformatf("UPDATE on the path in clock a+%0d", d));
    sync_ack_at(activation + longint'(d), 32'h1);
    chk.check(sync_model.resolve_late(activation + stop_edge),
              $sformatf("late check ends in clock a+%0d, inside the allowed clocks", stop_edge));

    // Read from the clock after the stop, because the model stops SYNC0 at the write
    if (tb_if.cycle + 3 <= activation + stop_edge) clk_rst.before_edge(activation + stop_edge - 1);
    for (int k = 0; k < 20; k++) sync_status_at(tb_if.cycle + 3, "pending bit after a late start", data);
    chk.check_eq("START_LATE", data[8], 1'b1);
    chk.check_eq($sformatf("pending bit after UPDATE in clock a+%0d, late check in a+%0d", d, stop_edge),
                 data[2], d == int'(stop_edge));
    sync_write_start(sync_start_ahead(2000, 2100));
    sync_activate(SYNC_CYCLIC, 1'b0);
    sync_status_at(apb.last.done_edge + 2, "after the ACT0 write", data);
    chk.check_eq("pending bit cleared by the ACT0 write", data[2], 1'b0);
    sync_stop();
    sync_compare("late start");
  end
endtask

// A write with ACT0 clear while SYNC0 is off keeps the pending bit
task automatic sync_pending_write_off();
  logic [63:0] start;
  logic [31:0] data;
  sync_clear_status();
  start = sync_start_ahead(3000, 3100);
  sync_configure(start, 0, 1000, 0, 1);
  sync_activate(SYNC_SINGLE, 1'b0);
  sync_wait_until(start + 200);
  sync_write(REG_SYNC_CMD, 32'h1);
  sync_wait_until(start + 2000);
  sync_stop();
  sync_status_at(apb.last.done_edge + 2, "ACT0 clear while SYNC0 is off", data);
  chk.check_eq("pending bit after a write with ACT0 clear while off", data[2], 1'b1);
  sync_write_start(sync_start_ahead(2000, 2100));
  sync_activate(SYNC_SINGLE, 1'b0);
  sync_status_at(apb.last.done_edge + 2, "after the ACT0 write", data);
  sync_wait_ns(4000);
  sync_compare("write with ACT0 clear while off");
endtask

// Pending update: the clocks in which SYNC_STATUS [2] sets and clears, and
// the cases in which it stays set after SYNC0 stops
task automatic sync_pending();
  logic [63:0] start;
  logic [31:0] data;
  sync_begin(sync_random_load());

  chk.note("UPDATE while SYNC0 is off is ignored");
  sync_write(REG_SYNC_CMD, 32'h1);
  sync_status_at(apb.last.done_edge + 2, "UPDATE while off", data);

  chk.note("cyclic: the bit is read in the clock of the rise hit and the clocks around it");
  for (int d = -1; d <= 2; d++) begin
    for (int mode = 0; mode < 2; mode++) begin
      longint unsigned hit;
      sync_clear_status();
      start = sync_start_ahead(3000, 3100);
      sync_configure(start, 4000, mode ? 8 : 1000, 0, 1);
      sync_activate(mode ? SYNC_ACK : SYNC_CYCLIC, 1'b0);
      sync_wait_until(start + 1500);
      sync_write(REG_SYNC0_CYCLE, 4100);
      sync_write(REG_SYNC_CMD, 32'h1);
      sync_status_at(apb.last.done_edge + 2, "UPDATE while running", data);
      chk.check_eq("pending bit set by UPDATE", data[2], 1'b1);
      sync_model.advance(tb_if.cycle);
      hit = sync_model.next_hit(0);
      chk.note($sformatf("%s: read at the rise hit %s%0d%s", mode ? "acknowledged" : "cyclic",
                         d < 0 ? "-" : "+", d < 0 ? -d : d, mode ? " (an overrun)" : ""));
      sync_status_at(hit + longint'(d), "pending bit around the rise hit", data);
      sync_wait_ns(2000);
      sync_write(REG_SYNC_CMD, 32'h1);
      sync_stop();
      sync_status_at(apb.last.done_edge + 2, "after a deactivation", data);
      chk.check_eq("pending bit cleared by a deactivation", data[2], 1'b0);
      sync_write(REG_SYNC_CMD, 32'h6);
      sync_compare("pending bit at a rise hit");
    end
  end

  chk.note("single-shot: UPDATE after the rise hit stays pending after the stop");
  sync_pending_single();
  chk.note("a write with ACT0 clear while SYNC0 is off");
  sync_pending_write_off();
  chk.note("UPDATE in the clock of a late start");
  sync_pending_late();
  sync_check_irq("pending update");
  sync_finish("pending update");
endtask

// SYNC0_NEXT and SYNC1_NEXT read in the clock before and the clock of every
// change; the activation load is read in the first free clock after the write
task automatic sync_next_clocks();
  int unsigned checked[2][4][2];
  string       kind_names[4];
  kind_names = '{"activation load", "SYNC0 target", "SYNC1 base", "SYNC1 target"};
  foreach (checked[n, k, o]) checked[n][k][o] = 0;
  sync_begin(sync_random_load());
  for (int round = 0; round < 18; round++) begin
    logic [1:0]      mode;
    logic [31:0]     div;
    logic [63:0]     start;
    longint unsigned activation;
    longint unsigned last_path;
    longint unsigned horizon;
    int              offset;
    int              first_read;
    offset = round % 2 == 0 ? -1 : 0;
    first_read = round / 2 % 3;
    mode = round / 6 == 2 ? SYNC_SINGLE : SYNC_CYCLIC;
    div = round / 6 == 1 ? 2 : 1;
    start = sync_start_ahead(1500, 1600);
    chk.note($sformatf("round %0d: mode %0d, N %0d, reads %0s the change", round, mode, div,
                       offset < 0 ? "one clock before" : "in the clock of"));
    sync_configure(start, 3000, 500, round % 4 < 2 ? 1200 : 20, div);
    sync_activate(mode, SYNC1_EN);
    activation = apb.last.done_edge - 1;

    // Read one register in the first free clock, or leave it free for the next change
    last_path = activation - 3;
    if (first_read < 2 && !(first_read == 1 && !SYNC1_EN)) begin
      sync_next_at(first_read, activation + 3, "activation load");
      checked[first_read][NEXT_START][1]++;
      last_path = activation + 3;
    end

    // Read each later change of either register at its clock plus the offset
    horizon = sync_time.first_at_least({start + 4 * 3000 + 600, 32'h0}, tb_if.cycle);
    while (tb_if.cycle + 8 < horizon) begin
      int              best_n;
      int              best_i;
      longint unsigned best_path;
      sync_model.advance(tb_if.cycle + 8);
      best_n = -1;
      best_i = -1;
      best_path = 0;
      for (int n = 0; n < 2; n++) begin
        for (int i = 0; i < sync_model.next_log[n].size(); i++) begin
          longint unsigned path;
          path = sync_model.next_log[n][i].from_edge + longint'(offset);
          if (sync_model.next_log[n][i].from_edge <= activation + 1 &&
              sync_model.next_log[n][i].kind == NEXT_START) continue;
          if (path < last_path + 6 || path < tb_if.cycle + 3) continue;
          if (best_n < 0 || path < best_path) begin
            best_n = n;
            best_i = i;
            best_path = path;
          end
        end
      end
      if (best_n < 0) begin
        clk_rst.clocks(4);
        continue;
      end
      if (best_n == 1 && !SYNC1_EN) begin
        last_path = best_path;
        continue;
      end
      if (sync_model.next_log[best_n][best_i].from_edge < activation + 16)
        chk.note($sformatf("SYNC%0d_NEXT shows its first computed value in clock a+%0d, read in a+%0d",
                           best_n, sync_model.next_log[best_n][best_i].from_edge - activation,
                           best_path - activation));
      sync_next_at(best_n, best_path, kind_names[sync_model.next_log[best_n][best_i].kind]);
      checked[best_n][sync_model.next_log[best_n][best_i].kind][offset + 1]++;
      last_path = best_path;
    end
    chk.check(sync_model.next_exact, $sformatf("round %0d: the model follows every clock (%s)", round,
                                               sync_model.next_inexact_why));

    // Stop between changes; the registers keep their values
    sync_model.advance(tb_if.cycle + 8);
    while (!sync_model.quiet(tb_if.cycle + 1, tb_if.cycle + 24)) begin
      clk_rst.clocks(8);
      sync_model.advance(tb_if.cycle + 8);
    end
    clk_rst.clocks(10);
    sync_stop();
    sync_next_at(0, tb_if.cycle + 4, "after the stop");
    sync_next_at(1, tb_if.cycle + 4, "after the stop");
    sync_compare("next registers");
  end
  foreach (checked[n, k, o]) begin
    string when;
    if (n == 1 && !SYNC1_EN) continue;
    if (k == NEXT_START && o != 1) continue;
    if (n == 0 && (k == NEXT_BASE || k == NEXT_TARGET1)) continue;
    if (n == 1 && k == NEXT_TARGET0) continue;
    when = k == NEXT_START ? "in the first free clock after" : o == 0 ? "one clock before" :
           "in the clock of";
    chk.note($sformatf("SYNC%0d_NEXT %s read %s the change: %0d times", n, kind_names[k], when,
                       checked[n][k][o]));
    chk.check(checked[n][k][o] != 0, $sformatf("SYNC%0d_NEXT %s read %s the change", n,
                                               kind_names[k], when));
  end
  sync_check_irq("next registers");
  sync_finish("next registers");
endtask

// ACK0 and ACK1 in cyclic and single-shot mode are ignored, also while the
// output is high and in the clocks of its edges
task automatic sync_ack_ignored();
  sync_begin(sync_random_load());
  for (int round = 0; round < 2; round++) begin
    logic [1:0] mode;
    mode = round == 0 ? SYNC_CYCLIC : SYNC_SINGLE;
    for (int place = 0; place < 6; place++) begin
      logic [63:0]     start;
      longint unsigned hit;
      longint unsigned rise_edge;
      longint unsigned path;
      sync_clear_status();
      start = sync_start_ahead(3000, 3100);
      sync_configure(start, 4000, 1000, 300, 1);
      sync_activate(mode, SYNC1_EN);
      sync_model.advance(tb_if.cycle);
      hit = sync_model.next_hit(0);
      sync_model.advance(hit);
      rise_edge = sync_model.changes[0][$].edge_num;
      case (place)
        0: path = hit;
        1: path = rise_edge;
        2: path = rise_edge + 1;
        default: path = 0;
      endcase
      if (place >= 3) begin
        sync_wait_until(start + 200);
        sync_model.advance(tb_if.cycle);
        hit = sync_model.next_hit(0);
        path = place == 3 ? hit - 1 : place == 4 ? hit : hit + 1;
      end
      chk.note($sformatf("mode %0d: ACK0 and ACK1 on the path in clock %0d (%s)", mode, path,
                         place == 0 ? "rise hit" : place == 1 ? "rise edge" :
                         place == 2 ? "first high clock" : place == 3 ? "clock before the fall hit" :
                         place == 4 ? "fall hit" : "clock after the fall hit"));
      sync_ack_at(path, 32'h6);
      sync_wait_until(start + 2 * 4000 + 100);
      sync_write(REG_SYNC_CMD, 32'h6);
      sync_compare($sformatf("acknowledge in mode %0d", mode));
      sync_check_status("acknowledge ignored");
      sync_stop();
    end
  end
  sync_check_irq("acknowledge ignored");
  sync_finish("acknowledge ignored");
endtask

// An activation in the clock of the last result of a late SYNC1 check that a
// step requested. The step in clock s passes both pending targets. Both checks
// request in s + 2, SYNC0 (granted first, because SYNC1 was granted last) is
// granted in s + 2 and SYNC1 in s + 7, and each last result comes six clocks
// after its grant, so LATE0 shows from s + 8 and LATE1 from s + 13. Case 0
// activates in s + 13, which ignores the SYNC1 result. Case 1 activates in
// s + 14, after LATE1 has set, and case 2 does not activate.
// o_irq of each clock in sync_activate_at_old_result, kept at module scope
// because Verilator refuses a forked write of a task's associative array
bit sync_irq_seen[longint unsigned];

task automatic sync_activate_at_old_result();
  localparam longint unsigned Cycle = 15000;
  logic [63:0]     start;
  logic [63:0]     target0;
  logic [63:0]     new_start;
  logic [31:0]     data;
  logic            err;
  longint unsigned landing;
  apb_result_t     result;
  process          sampler;
  sync_begin(sync_random_load());

  // Record o_irq in every clock, sampled in its low phase
  fork
    begin
      sampler = process::self();
      forever begin
        @(negedge tb_if.clk);
        sync_irq_seen[tb_if.cycle + 1] = tb_if.irq;
      end
    end
  join_none
  wait (sampler != null);
  apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_SYNC_ERR, 4'hF, err);

  for (int c = 0; c < 3; c++) begin
    longint unsigned act_edge;
    bit              late1_expected;
    chk.note($sformatf("case %0d: %s", c, c == 0 ? "activation in s + 13" :
                       c == 1 ? "activation in s + 14" : "no activation"));
    sync_clear_status();
    sync_check_irq($sformatf("case %0d before the run", c));

    // Run both outputs for two cycles
    start = sync_start_ahead(3000, 3500);
    sync_configure(start, Cycle, 2000, 4000, 1);
    sync_activate(SYNC_CYCLIC, 1'b1);
    target0 = start + 2 * Cycle;
    new_start = target0 + 64'd20000;
    sync_wait_until(target0 - 64'd6500);
    sync_write_start(new_start);
    sync_model.advance(tb_if.cycle);
    chk.check_eq("pending SYNC0 target before the step", sync_model.rise_target[0], target0);
    if (SYNC1_EN) begin
      chk.check_eq("pending SYNC1 target before the step", sync_model.rise_target[1],
                   target0 + 64'd4000);
      chk.check_eq("SYNC1 granted last before the step", sync_model.last_granted, 1);
    end

    // Step past both targets about 5 us before the start
    sync_wait_until(target0 - 64'd5200);
    landing = tb_if.cycle + 12;
    sync_step_at(landing, 64'sd12000);
    chk.note($sformatf("step lands in clock s = %0d, %0d ns before the SYNC0 target", landing,
                       $signed(target0 - sync_ns(landing - 1))));

    // Clear the SYNC interrupt bits on the path in s + 10, after the LATE0 event in s + 9
    clk_rst.before_edge(landing + 10 - 1);
    apb.access(1'b1, REG_IRQ_STATUS, 32'h0000_000F, 4'hF, result);
    chk.check_eq("interrupt clear on the path in s + 10", result.done_edge - 1, landing + 10);
    sync_model.advance(landing + 10);
    sync_model.err_events = 0;
    sync_model.overrun_events = 0;
    sync_model.rise_events[0] = 0;
    sync_model.rise_events[1] = 0;

    // Activate in s + 13 or s + 14
    act_edge = 0;
    if (c < 2) begin
      clk_rst.before_edge(landing + 13 + c - 1);
      sync_activate(SYNC_CYCLIC, 1'b1);
      act_edge = apb.last.done_edge - 1;
      chk.check_eq("activation on the planned path clock", act_edge, landing + 13 + c);
    end

    // Status right after the last result
    sync_status_at(landing + 20, "after the last check result", data);
    late1_expected = SYNC1_EN && c != 0;
    chk.check_eq($sformatf("case %0d: LATE0", c), data[10], 1'b1);
    chk.check_eq($sformatf("case %0d: LATE1", c), data[11], late1_expected);
    chk.check_eq($sformatf("case %0d: START_LATE", c), data[8], 1'b0);
    chk.check_eq($sformatf("case %0d: SYNC0 runs", c), data[0], c < 2);
    chk.check_eq($sformatf("case %0d: SYNC1 runs", c), data[1], c < 2 && SYNC1_EN);

    // o_irq: the LATE0 event in s + 9 raises it in s + 11, the clear drops it
    // in s + 12, and a LATE1 event in s + 14 raises it again in s + 16
    clk_rst.before_edge(landing + 60);
    chk.check_eq($sformatf("case %0d: o_irq in s + 10", c), sync_irq_seen[landing + 10], 1'b0);
    chk.check_eq($sformatf("case %0d: o_irq in s + 11 from LATE0", c), sync_irq_seen[landing + 11], 1'b1);
    for (longint unsigned x = landing + 12; x < landing + 60; x++)
      chk.check_eq($sformatf("case %0d: o_irq in s + %0d", c, x - landing), sync_irq_seen[x],
                   late1_expected && x >= landing + 16);

    // Both outputs run the new start
    if (c < 2) begin
      sync_wait_until(new_start + 2 * Cycle + 8000);
      sync_compare($sformatf("case %0d: new start", c));
      chk.check(sync_model.rise_events[0] >= 3, $sformatf("case %0d: SYNC0 rose at the new start", c));
      chk.check(sync_model.rise_events[1] >= (SYNC1_EN ? 3 : 0),
                $sformatf("case %0d: SYNC1 rose after the new start", c));
      sync_check_status($sformatf("case %0d: new start", c), 1'b1, 1'b1);
      sync_check_irq($sformatf("case %0d: new start", c));
      sync_stop();
    end else begin
      sync_wait_ns(5000);
      sync_compare("no activation");
      sync_check_status("no activation", 1'b1, 1'b1);
      sync_check_irq("no activation");
    end
  end
  if (!SYNC1_EN) chk.check_eq("SYNC1 never changed", sync_compared[1], 0);
  sampler.kill();
  sync_finish("activation at an old result");
endtask

// Fine codes shown in a clock in which their output does not change, counted
// in every low phase. Module scope, because Verilator refuses a forked write
// of a task's own variables.
int unsigned     sync_stray_codes[2];
longint unsigned sync_stray_first[2];
logic            sync_code_level[2];
process          sync_code_sampler;

task automatic sync_watch_codes();
  if (sync_code_sampler != null) return;
  fork
    begin
      sync_code_sampler = process::self();
      forever begin
        @(negedge tb_if.clk);
        if (tb_if.sync0_fine !== 4'd0 && tb_if.sync0 === sync_code_level[0]) begin
          if (sync_stray_codes[0] == 0) sync_stray_first[0] = tb_if.cycle;
          sync_stray_codes[0]++;
        end
        if (tb_if.sync1_fine !== 4'd0 && tb_if.sync1 === sync_code_level[1]) begin
          if (sync_stray_codes[1] == 0) sync_stray_first[1] = tb_if.cycle;
          sync_stray_codes[1]++;
        end
        sync_code_level[0] = tb_if.sync0;
        sync_code_level[1] = tb_if.sync1;
      end
    end
  join_none
  wait (sync_code_sampler != null);
endtask

function automatic void sync_check_codes(string what);
  for (int n = 0; n < 2; n++) begin
    chk.check(sync_stray_codes[n] == 0,
              $sformatf("%s: SYNC%0d fine code without an output change in %0d clocks, first after edge %0d",
                        what, n, sync_stray_codes[n], sync_stray_first[n]));
    sync_stray_codes[n] = 0;
  end
endfunction

// Compare hit clock of a target, from subsection Edge timing: the first clock
// whose time is past X - 3.75 ns with fine codes, or at least X without them
function automatic longint unsigned sync_hit_clock(logic [63:0] target, longint unsigned from_edge);
  logic [95:0] x;
  x = {target, 32'h0};
  if (FINE_EN) return sync_time.first_at_least(x - (96'd960 << 24) + 96'd1, from_edge);
  return sync_time.first_at_least(x, from_edge);
endfunction

// SYNC1 after a SYNC_CTRL write on the path in clock write_edge, from the
// recorded changes alone: a pulse in progress falls at the end of that clock
// with code 0, then one pulse follows per target. A rise lies within one fine
// step of its target. A fall does too, or lies at the end of the clock of its
// acknowledge with code 0 where ack_edges gives that clock.
function automatic void sync1_check_after(string what, longint unsigned write_edge,
                                          logic [63:0] targets[$], logic [31:0] width,
                                          longint unsigned ack_edges[$] = {});
  odc_sync_edge_t after[$];
  bit             high;
  high = 1'b0;
  foreach (sync_rec.edges[1][i]) begin
    if (sync_rec.edges[1][i].edge_num < write_edge) high = sync_rec.edges[1][i].level;
    else after.push_back(sync_rec.edges[1][i]);
  end

  // Pulse in progress
  if (high) begin
    chk.check(after.size() != 0 && after[0].level == 1'b0 && after[0].edge_num == write_edge &&
              after[0].fine == 4'd0,
              $sformatf("%s: SYNC1 high in the write's clock %0d falls at its end with code 0 (next change %s)",
                        what, write_edge, after.size() == 0 ? "none" :
                        $sformatf("%s at edge %0d code %0d", after[0].level ? "rise" : "fall",
                                  after[0].edge_num, after[0].fine)));
    if (after.size() != 0 && after[0].level == 1'b0 && after[0].edge_num == write_edge)
      void'(after.pop_front());
  end

  // Pulses of the new targets, paired only when the count matches
  chk.check(after.size() == 2 * targets.size(),
            $sformatf("%s: %0d SYNC1 changes after the write, expected %0d", what, after.size(),
                      2 * targets.size()));
  if (after.size() != 2 * targets.size()) return;
  foreach (targets[k]) begin
    chk.check(after[2*k].level == 1'b1 && after[2*k+1].level == 1'b0,
              $sformatf("%s: SYNC1 pulse %0d rises and falls", what, k));
    sync_check_placement(1, after[2*k], targets[k], what);
    if (k < ack_edges.size())
      chk.check(after[2*k+1].edge_num == ack_edges[k] && after[2*k+1].fine == 4'd0,
                $sformatf("%s: SYNC1 pulse %0d falls at edge %0d code %0d, expected the acknowledge's edge %0d code 0",
                          what, k, after[2*k+1].edge_num, after[2*k+1].fine, ack_edges[k]));
    else
      sync_check_placement(1, after[2*k+1], targets[k] + width, what);
  end
endfunction

// SYNC_CTRL, SYNC_STATUS and both NEXT registers against values taken from
// the specification; a NEXT value of zero is not checked
task automatic sync1_expect_regs(string what, logic [31:0] control, logic [31:0] status,
                                 logic [63:0] next0, logic [63:0] next1);
  logic [31:0] data;
  logic [63:0] next;
  logic        err;
  apb.read(REG_SYNC_CTRL, data, err);
  chk.check_eq($sformatf("%s: SYNC_CTRL", what), data, control);
  apb.read(REG_SYNC_STATUS, data, err);
  chk.check_eq($sformatf("%s: SYNC_STATUS", what), data, status);
  if (next0 != 0) begin
    apb.read64(REG_SYNC0_NEXT_LO, next, err);
    chk.check_eq($sformatf("%s: SYNC0_NEXT", what), next, next0);
  end
  if (next1 != 0) begin
    apb.read64(REG_SYNC1_NEXT_LO, next, err);
    chk.check_eq($sformatf("%s: SYNC1_NEXT", what), next, next1);
  end
endtask

// A single-shot activation while the single-shot SYNC1 of the one before
// still runs after SYNC0 has stopped. Round 0 is the case in which SYNC1 is
// high at the write and the new target follows its old fall. Round 1 writes
// while SYNC1 waits for its rise, round 2 shortly before the old fall, and
// round 3 puts the new target inside the old pulse.
task automatic sync1_single_again();
  sync_begin(0);
  sync_watch_codes();
  for (int round = 0; round < 4; round++) begin
    logic [63:0]     base;
    logic [31:0]     first_width;
    logic [63:0]     write_at;
    logic [63:0]     start;
    logic [31:0]     shift;
    logic [63:0]     target;
    longint unsigned write_edge;
    string           what;
    base = round == 0 ? 64'd0 : sync_now() + 64'd1000;
    first_width = round == 1 || round == 3 ? 32'd1000 : 32'd5000;
    case (round)
      0: begin write_at = 7500; start = 8505; shift = 3000; end
      1: begin write_at = 3600; start = 5000; shift = 3000; end
      2: begin write_at = 9400; start = 10000; shift = 3000; end
      default: begin write_at = 4800; start = 5300; shift = 0; end
    endcase
    target = base + start + shift;
    what = $sformatf("single-shot again, round %0d", round);
    chk.note($sformatf("round %0d: first pulse at %0d ns, second activation at %0d ns, new SYNC1 target %0d ns",
                       round, base + 2000, base + write_at, target));

    // Run both outputs once
    sync_clear_status();
    sync_configure(base + 2000, 200000, first_width, 2500, 1);
    sync_activate(SYNC_SINGLE, 1'b1);

    // Activate again after SYNC0 has stopped
    sync_wait_until(base + write_at - 100);
    sync_configure(base + start, 4000, 100, shift, 1);
    sync_wait_until(base + write_at);
    sync_activate(SYNC_SINGLE, 1'b1);
    write_edge = apb.last.done_edge - 1;

    // One pulse at the new target, then both outputs stop
    sync_wait_until(target + 3500);
    sync1_expect_regs(what, 32'h4, 32'h0, base + start, target);
    sync1_check_after(what, write_edge, {target}, 100);
    sync_check_codes(what);
    sync_check_status(what, 1'b1, 1'b1);
    sync_compare(what);
  end
  sync_check_irq("single-shot again");
  sync_finish("single-shot again");
endtask

// A cyclic or acknowledged activation whose first SYNC1 target falls inside
// the pulse of a single-shot SYNC1 that still runs. Round 0 runs the long
// pulses of the first activation and the short cycle with a shift of 0. Round
// 1 shifts SYNC1 by 500 ns with N = 2, and round 2 runs acknowledged.
task automatic sync1_restart_in_pulse();
  sync_begin(0);
  sync_watch_codes();
  for (int round = 0; round < 3; round++) begin
    logic [63:0]     base;
    logic [31:0]     first_width;
    logic [63:0]     write_at;
    logic [63:0]     start;
    logic [31:0]     shift;
    logic [31:0]     div;
    logic [1:0]      mode;
    logic [63:0]     targets[$];
    longint unsigned acks[$];
    longint unsigned write_edge;
    string           what;
    base = round == 0 ? 64'd0 : sync_now() + 64'd1000;
    first_width = round == 0 ? 32'd100000 : 32'd20000;
    write_at = 64'(first_width) + 2200;
    start = write_at + 1066;
    shift = round == 0 ? 32'd0 : 32'd500;
    div = round == 1 ? 32'd2 : 32'd1;
    mode = round == 2 ? SYNC_ACK : SYNC_CYCLIC;
    what = $sformatf("restart in the pulse, round %0d", round);
    chk.note($sformatf("round %0d: SYNC1 high from %0d to %0d ns, activation at %0d ns, first SYNC1 target %0d ns",
                       round, base + 2005 + 3000, base + 2005 + 3000 + first_width,
                       base + write_at, base + start + shift));

    // Long single-shot pulses
    sync_clear_status();
    sync_configure(base + 2005, 200000, first_width, 3000, 1);
    sync_activate(SYNC_SINGLE, 1'b1);

    // Activate again while SYNC1 is high
    sync_wait_until(base + write_at - 100);
    sync_configure(base + start, 3000, 200, shift, div);
    sync_wait_until(base + write_at);
    sync_activate(mode, 1'b1);
    write_edge = apb.last.done_edge - 1;

    // Five SYNC0 cycles, acknowledged 300 ns after each rise
    for (int k = 0; k < 5; k++) begin
      logic [63:0] target0;
      target0 = base + start + 64'(k) * 3000;
      if (k % div == 0) targets.push_back(target0 + shift);
      if (mode != SYNC_ACK) continue;
      sync_wait_until(target0 + 300);
      sync_write(REG_SYNC_CMD, 32'h2);
      sync_wait_until(target0 + shift + 300);
      sync_write(REG_SYNC_CMD, 32'h4);
      acks.push_back(apb.last.done_edge - 1);
    end
    sync_wait_until(base + start + 5 * 3000 - 1500);
    sync1_expect_regs(what, {28'h0, mode, 2'b11}, 32'h3, base + start + 5 * 3000,
                      base + start + (div == 2 ? 12000 : 15000) + shift);
    sync1_check_after(what, write_edge, targets, 200, acks);
    sync_check_codes(what);
    sync_check_status(what, 1'b1, 1'b1);
    sync_compare(what);
    sync_stop();
    clk_rst.clocks(8);
    sync_compare(what);
  end
  sync_check_irq("restart in the pulse");
  sync_finish("restart in the pulse");
endtask

// Writes of SYNC_CTRL with ACT0 clear, and one refused activation, after a
// single-shot SYNC0 has stopped and while SYNC1 waits for its target or is
// high. Each stops SYNC1 from the next clock.
task automatic sync1_off_act0_clear();
  logic [31:0] values[$];
  sync_begin(sync_random_load());
  sync_watch_codes();
  values = '{32'h2, 32'h6, 32'hA, 32'hE, 32'h0, 32'hF};
  for (int high = 0; high < 2; high++) begin
    foreach (values[v]) begin
      logic [63:0]     start;
      longint unsigned write_edge;
      logic [63:0]     targets[$];
      string           what;
      if (high && values[v] == 32'hE) continue;
      what = $sformatf("SYNC_CTRL 0x%0h while SYNC1 %s", values[v], high ? "is high" : "waits");
      chk.note(what);
      sync_clear_status();
      start = sync_now() + 2000;
      sync_configure(start, 100000, 3000, 6000, 1);
      sync_activate(SYNC_SINGLE, 1'b1);
      sync_wait_until(start + (high ? 64'd7500 : 64'd3400));
      sync_write(REG_SYNC_CTRL, values[v]);
      write_edge = apb.last.done_edge - 1;

      // Read back at once, then after the old target has passed
      sync1_expect_regs({what, ", at once"}, values[v] & 32'hC, values[v] == 32'hF ? 32'h200 : 32'h0,
                        0, 0);
      sync_wait_until(start + 10000);
      sync1_expect_regs(what, values[v] & 32'hC, values[v] == 32'hF ? 32'h200 : 32'h0, 0, 0);
      sync1_check_after(what, write_edge, targets, 3000);
      sync_check_codes(what);
      sync_check_status(what);
      sync_compare(what);
    end
  end
  sync_check_irq("ACT0 clear");
  sync_finish("ACT0 clear");
endtask

// An acknowledged activation, followed by ACK1, while a single-shot SYNC1 of
// the activation before is high. The write ends the pulse, and the old fall
// places nothing. Round 0 writes ACK1 right after the activation, round 1
// 20 clocks later, round 2 not at all, and round 3 activates cyclic instead.
task automatic sync1_ack_after_single();
  sync_begin(0);
  sync_watch_codes();
  for (int round = 0; round < 4; round++) begin
    logic [63:0]     base;
    logic [63:0]     start;
    logic [1:0]      mode;
    logic [63:0]     targets[$];
    longint unsigned acks[$];
    longint unsigned write_edge;
    string           what;
    base = round == 0 ? 64'd0 : sync_now() + 64'd1000;
    mode = round == 3 ? SYNC_CYCLIC : SYNC_ACK;
    what = $sformatf("ACK1 after a single-shot SYNC1, round %0d", round);
    chk.note($sformatf("round %0d: SYNC1 high from %0d to %0d ns, activation in mode %0d at %0d ns",
                       round, base + 4500, base + 9500, mode, base + 7500));

    // SYNC1 high from 4,500 to 9,500 ns
    sync_clear_status();
    sync_configure(base + 2000, 200000, 5000, 2500, 1);
    sync_activate(SYNC_SINGLE, 1'b1);

    // Activate again in its pulse, then acknowledge SYNC1
    sync_wait_until(base + 7500);
    start = sync_now() + 1000;
    sync_configure(start, 4000, 100, 3000, 1);
    sync_activate(mode, 1'b1);
    write_edge = apb.last.done_edge - 1;
    if (round == 1) clk_rst.clocks(20);
    if (round != 2) sync_write(REG_SYNC_CMD, 32'h4);

    // Two cycles of the new activation, acknowledged 300 ns after each rise
    for (int k = 0; k < 2; k++) begin
      logic [63:0] target0;
      target0 = start + 64'(k) * 4000;
      targets.push_back(target0 + 3000);
      if (mode != SYNC_ACK) continue;
      sync_wait_until(target0 + 300);
      sync_write(REG_SYNC_CMD, 32'h2);
      sync_wait_until(target0 + 3300);
      sync_write(REG_SYNC_CMD, 32'h4);
      acks.push_back(apb.last.done_edge - 1);
    end
    sync_wait_until(start + 7800);
    sync1_expect_regs(what, {28'h0, mode, 2'b11}, 32'h3, start + 8000, start + 11000);
    sync1_check_after(what, write_edge, targets, 100, acks);
    sync_check_codes(what);
    sync_check_status(what, 1'b1, 1'b1);
    sync_compare(what);
    sync_stop();
    clk_rst.clocks(8);
    sync_compare(what);
  end
  sync_check_irq("ACK1 after a single-shot SYNC1");
  sync_finish("ACK1 after a single-shot SYNC1");
endtask

// A forward step past both pending targets, with its strobe in every clock
// from 4 before to 10 after the compare hit of a SYNC1 rise, in cyclic and in
// acknowledged mode. The hit clock comes from the target and the clock times,
// checked first against the observed rise of the cycle before.
task automatic sync1_step_after_hit();
  localparam longint unsigned Cycle = 3000;
  localparam longint unsigned Shift = 700;
  sync_begin(sync_random_load());
  sync_watch_codes();
  for (int round = 0; round < 2; round++) begin
    logic [1:0] mode;
    mode = round == 0 ? SYNC_CYCLIC : SYNC_ACK;
    for (int offset = -4; offset <= 10; offset++) begin
      logic [63:0]     start;
      logic [63:0]     target1;
      logic [31:0]     data;
      logic            err;
      longint unsigned hit;
      apb_result_t     result;
      odc_sync_edge_t  rise;
      bit              found;
      string           what;
      what = $sformatf("mode %0d, strobe %0d clocks from the SYNC1 rise hit", mode, offset);
      chk.note(what);
      sync_clear_status();
      start = sync_start_ahead(1500, 1600);
      sync_configure(start, Cycle, 100, Shift, 1);
      sync_activate(mode, 1'b1);

      // Two cycles, acknowledged in acknowledged mode
      for (int k = 0; k < 2; k++) begin
        if (mode != SYNC_ACK) continue;
        sync_wait_until(start + 64'(k) * Cycle + 300);
        sync_write(REG_SYNC_CMD, 32'h2);
        sync_wait_until(start + 64'(k) * Cycle + Shift + 300);
        sync_write(REG_SYNC_CMD, 32'h4);
      end

      // Hit clock of the second SYNC1 rise against its output change
      target1 = start + Cycle + Shift;
      sync_wait_until(target1 + 400);
      hit = sync_hit_clock(target1, tb_if.cycle - 1000);
      found = 1'b0;
      foreach (sync_rec.edges[1][i]) begin
        if (sync_rec.edges[1][i].level && sync_rec.edges[1][i].edge_num + 20 > hit &&
            sync_rec.edges[1][i].edge_num < hit + 20) begin
          rise = sync_rec.edges[1][i];
          found = 1'b1;
        end
      end
      chk.check(found && (FINE_EN ? (rise.edge_num == hit + 1 ||
                                     (rise.edge_num == hit + 2 && rise.fine == 4'd0))
                                  : rise.edge_num == hit),
                $sformatf("%s: SYNC1 rise at edge %0d code %0d follows its hit clock %0d", what,
                          rise.edge_num, rise.fine, hit));

      // Stage the step, then land its strobe near the third SYNC1 rise hit
      apb.access(1'b1, REG_STEP_LO, 32'd20000, 4'hF, result);
      sync_check_path(result);
      if (mode == SYNC_ACK) begin
        sync_wait_until(start + 2 * Cycle + 300);
        sync_write(REG_SYNC_CMD, 32'h2);
      end
      hit = sync_hit_clock(start + 2 * Cycle + Shift, tb_if.cycle + 1);
      sync_step_at(hit + 64'(offset), 64'sd20000, 1'b1);

      // Both targets late, both outputs stopped
      sync_wait_ns(2 * Cycle);
      apb.read(REG_SYNC_STATUS, data, err);
      chk.check(data[10] && data[11] && data[1:0] == 2'b00,
                $sformatf("%s: LATE0 and LATE1 set and both outputs stopped, SYNC_STATUS 0x%0h", what,
                          data));
      sync_check_codes(what);
      sync_check_status(what);
      sync_compare(what);
    end
  end
  sync_check_irq("step after a SYNC1 hit");
  sync_finish("step after a SYNC1 hit");
endtask

// SYNC_CTRL read, and written with ACT0 clear and ACT1 set, in the clocks
// around the falling compare hit of a single-shot SYNC1 that runs on after
// SYNC0 has stopped. The model stops SYNC1 in the clock of that hit, as
// section Modes has SYNC0 stop.
task automatic sync1_single_stop();
  sync_begin(sync_random_load());
  sync_watch_codes();
  chk.note("SYNC_CTRL read, then written with 0x2, around the fall hit of a leftover SYNC1");
  for (int write = 0; write < 2; write++) begin
    for (int d = -1; d <= 2; d++) begin
      logic [63:0]     start;
      longint unsigned hit;
      string           what;
      what = $sformatf("%s at the SYNC1 fall hit %s%0d", write ? "0x2 written" : "read",
                       d < 0 ? "-" : "+", d < 0 ? -d : d);
      sync_clear_status();
      start = sync_now() + 2000;
      sync_configure(start, 100000, 1000, 2500, 1);
      sync_activate(SYNC_SINGLE, 1'b1);
      sync_wait_until(start + 3000);
      hit = sync_hit_clock(start + 3500, tb_if.cycle + 1);
      if (write) begin
        clk_rst.before_edge(longint'(hit) + d - 1);
        sync_write(REG_SYNC_CTRL, 32'h2);
        chk.check_eq({what, ": write on the planned path clock"}, apb.last.done_edge - 1, longint'(hit) + d);
      end else begin
        sync_check_at(longint'(hit) + d, what);
      end
      sync_wait_ns(1000);
      sync_check_codes(what);
      sync_check_status(what);
      sync_compare(what);
    end
  end
  sync_check_irq("single-shot SYNC1 stop");
  sync_finish("single-shot SYNC1 stop");
endtask

task automatic run_sync_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "sync_cyclic": sync_cyclic();
    "sync_single": sync_single();
    "sync_ack": sync_ack();
    "sync_start_rewrite": sync_start_rewrite();
    "sync_start_past": sync_start_past();
    "sync_steps": sync_steps();
    "sync_update": sync_update();
    "sync_reset": sync_reset();
    "sync_offset_zero": sync_offset_zero();
    "sync1_shift": sync1_shift();
    "sync1_multiple": sync1_multiple();
    "sync_refuse": sync_refuse();
    "sync_jitter": sync_jitter();
    "sync_steps_random": sync_steps_random();
    "sync_window": sync_window();
    "sync_window_edge": sync_window_edge();
    "sync_open_points": sync_open_points();
    "sync_update_short": sync_update_short();
    "sync_irq": sync_irq();
    "sync_dg_ignored": sync_dg_ignored();
    "sync_refuse_sweep": sync_refuse_sweep();
    "sync_random": sync_random();
    "sync_step_twice": sync_step_twice();
    "sync_step_restart": sync_step_restart();
    "sync_step_matrix": sync_step_matrix();
    "sync_pending": sync_pending();
    "sync_next_clocks": sync_next_clocks();
    "sync_ack_ignored": sync_ack_ignored();
    "sync_activate_at_old_result": sync_activate_at_old_result();
    "sync1_single_again": sync1_single_again();
    "sync1_restart_in_pulse": sync1_restart_in_pulse();
    "sync1_off_act0_clear": sync1_off_act0_clear();
    "sync1_ack_after_single": sync1_ack_after_single();
    "sync1_step_after_hit": sync1_step_after_hit();
    "sync1_single_stop": sync1_single_stop();
    default: found = 1'b0;
  endcase
endtask
