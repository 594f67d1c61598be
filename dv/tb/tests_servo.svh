// Otley-DC drift servo and monitor tests

// A frame with a reference write, as the servo environment tracks it
typedef struct {
  longint unsigned sof_edge;
  longint unsigned end_edge;
  logic [63:0]     written;
  bit              four_byte;
  ts_t             comp;
  bit              comp_taken;
} servo_frame_t;

localparam logic [14:0] SERVO_IRQ_BITS = (15'(1) << IRQ_LOCK) | (15'(1) << IRQ_PHASE_ALARM) |
    (15'(1) << IRQ_FREQ_ALARM) | (15'(1) << IRQ_REF_LOST);
localparam logic [1:0] SERVO_FREE_RUN = 2'd0;
localparam logic [1:0] SERVO_ACQUIRE = 2'd1;
localparam logic [1:0] SERVO_TRACK = 2'd2;
localparam logic [1:0] SERVO_HOLDOVER = 2'd3;

odc_host_model   svmodel;
odc_fpu          servo_fpu;
bit              servo_env_on = 1'b0;
bit              servo_irq_check_en = 1'b0;
servo_frame_t    servo_frames              [$];
longint unsigned servo_irq_checked;
longint unsigned servo_last_arrival;
longint unsigned servo_last_end;
int signed       servo_last_tdiff;
int unsigned     servo_applied;
int unsigned     servo_stale;
int unsigned     servo_reads;
int unsigned     servo_read_phase;
bit              servo_holdover_seen;
bit              servo_track_seen;

// Hand each difference to the model, follow the model's time in the frame
// time line and compare o_irq, in every clock out of reset
always @(posedge clk) begin
  longint unsigned now_edge;
  logic            expected;
  bit              known;
  if (servo_env_on && tb_if.rst_n === 1'b1 && rst_n_prev === 1'b1) begin
    now_edge = tb_if.cycle + 1;
    servo_take_frames(now_edge);
    svmodel.irq_output(now_edge, expected, known);
    servo_mirror(now_edge);
    if (svmodel.servo.state == SERVO_HOLDOVER) servo_holdover_seen = 1'b1;
    if (svmodel.servo.state == SERVO_TRACK) servo_track_seen = 1'b1;
    if (servo_irq_check_en && known) begin
      servo_irq_checked++;
      if (tb_if.irq !== expected)
        chk.check(1'b0, $sformatf(
                  "o_irq in clock %0d: seen %b, expected %b", now_edge, tb_if.irq, expected));
    end
  end
end

// Take the compensated time of each frame at its end, and decide its
// difference once its delivery clock has passed: a step strobe from the start
// of frame to the delivery clock drops it. A strobe up to the frame end sets
// STALE at the frame end, a later one in the delivery clock, and the error
// event follows one clock after the bit. The event of a drop at the frame end
// goes to the model in the clock after the end, not at the delivery, so that
// o_irq and a clear in between see it in its own clock.
function automatic void servo_take_frames(longint unsigned now_edge);
  foreach (servo_frames[k]) begin
    if (!servo_frames[k].comp_taken && servo_frames[k].end_edge < now_edge) begin
      servo_frames[k].comp = fmodel.frame_comp;
      servo_frames[k].comp_taken = 1'b1;
      foreach (svmodel.time_base.strobe_edges[j]) begin
        if (svmodel.time_base.strobe_edges[j] >= servo_frames[k].sof_edge &&
            svmodel.time_base.strobe_edges[j] <= servo_frames[k].end_edge) begin
          svmodel.add_irq_event(servo_frames[k].end_edge + 1, 15'(1) << IRQ_DG_ERR);
          break;
        end
      end
    end
  end
  while (servo_frames.size() != 0 && servo_arrival(
      servo_frames[0]
  ) < now_edge) begin
    servo_frame_t    item;
    longint unsigned arrival;
    bit              stale;
    bit              stale_at_end;
    ts_t             diff;
    item = servo_frames.pop_front();
    arrival = servo_arrival(item);
    stale = 1'b0;
    stale_at_end = 1'b0;
    foreach (svmodel.time_base.strobe_edges[k]) begin
      if (svmodel.time_base.strobe_edges[k] >= item.sof_edge &&
          svmodel.time_base.strobe_edges[k] <= arrival)
        stale = 1'b1;
      if (svmodel.time_base.strobe_edges[k] >= item.sof_edge &&
          svmodel.time_base.strobe_edges[k] <= item.end_edge)
        stale_at_end = 1'b1;
    end
    if (stale) begin
      chk.note($sformatf(
               "difference of clock %0d dropped: a step landed after its start of frame", arrival));
      servo_stale++;
      if (!stale_at_end) svmodel.add_irq_event(arrival + 1, 15'(1) << IRQ_DG_ERR);
      continue;
    end
    diff = odc_frame_model::tdiff_job(item.comp, item.written, item.four_byte);
    chk.note($sformatf(
             "difference %0d (0x%08h) reaches the servo in clock %0d",
             $signed(
                 odc_frame_model::saturate32(diff)
             ),
             odc_frame_model::saturate32(
                 diff
             ),
             arrival
             ));
    if (!odc_frame_model::fits32(diff)) svmodel.add_irq_event(arrival + 1, 15'(1) << IRQ_DG_ERR);
    svmodel.servo_difference(arrival, odc_frame_model::saturate32(diff));
    servo_last_arrival = arrival;
    servo_last_tdiff   = int'($signed(odc_frame_model::saturate32(diff)));
    servo_applied++;
  end
endfunction

// The difference of a good frame end reaches the servo in its delivery clock
function automatic longint unsigned servo_arrival(servo_frame_t item);
  return item.end_edge + odc_frame_model::TDIFF_DELIVERY;
endfunction

// Copy the model's time of an edge into the frame time line, so the frame
// model stamps starts of frame with the trimmed time
function automatic void servo_mirror(longint unsigned edge_num);
  logic [95:0] value;
  if (!svmodel.time_base.known(edge_num)) return;
  value = svmodel.time_base.at(edge_num);
  if (ftime.at(edge_num) !== value) ftime.anchor(edge_num, value, svmodel.time_base.trim);
endfunction

// Register access

// Check that an access took three clocks, so its register-path clock is
// the one before pready
function automatic void servo_check_timing(apb_result_t result);
  chk.check(result.completed && result.done_edge == result.setup_edge + 2, $sformatf(
            "APB 0x%03h with setup at %0d completes at %0d without waiting",
            result.addr,
            result.setup_edge,
            result.done_edge
            ));
endfunction

task automatic servo_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  apb_result_t result;
  logic        expected_err;
  apb.access(1'b1, addr, data, strb, result);
  servo_check_timing(result);
  svmodel.write(addr, data, strb, result.done_edge - 1, expected_err);
  chk.check(result.slverr === expected_err, $sformatf("write 0x%03h pslverr", addr));
endtask

// Read and compare with the model; path is the register-path clock, or 0
// for the next free one
task automatic servo_read(logic [11:0] addr, string what, longint unsigned path = 0,
                          output logic [31:0] data);
  apb_result_t        result;
  logic        [31:0] expected;
  logic        [31:0] care;
  logic               expected_err;
  if (path != 0) clk_rst.before_edge(path - 1);
  apb.access(1'b0, addr, '0, 4'h0, result);
  servo_check_timing(result);
  if (path != 0)
    chk.check(result.done_edge - 1 == path, $sformatf(
              "%s read 0x%03h on the path in clock %0d, wanted %0d",
              what,
              addr,
              result.done_edge - 1,
              path
              ));
  svmodel.read(addr, result.done_edge - 1, expected, care, expected_err);
  servo_reads++;
  chk.check(!$isunknown(result.rdata) && ((result.rdata ^ expected) & care) == 0, $sformatf(
            "%s read 0x%03h in clock %0d: seen 0x%08h, expected 0x%08h (mask 0x%08h)",
            what,
            addr,
            result.done_edge - 1,
            result.rdata,
            expected,
            care
            ));
  svmodel.decide(addr, result.done_edge - 1, result.rdata);
  data = result.rdata;
endtask

task automatic servo_check(logic [11:0] addr, string what, longint unsigned path = 0);
  logic [31:0] data;
  servo_read(addr, what, path, data);
endtask

// All 96 bits of the time in one clock
task automatic servo_check_time(string what, longint unsigned path = 0);
  servo_check(REG_SYSTIME_LO, {what, " SYSTIME_LO"}, path);
  servo_check(REG_SYSTIME_HI, {what, " SYSTIME_HI"});
  servo_check(REG_SYSTIME_FRAC, {what, " SYSTIME_FRAC"});
endtask

task automatic servo_check_all(string what);
  servo_check(REG_TRIM, {what, " TRIM"});
  servo_check(REG_SERVO_STATUS, {what, " SERVO_STATUS"});
  servo_check(REG_IRQ_STATUS, {what, " IRQ_STATUS"});
  servo_check_time(what);
endtask

// Clear every sticky bit of SERVO_STATUS and IRQ_STATUS
task automatic servo_clear_status();
  servo_write(REG_SERVO_STATUS, 32'hF0);
  servo_write(REG_IRQ_STATUS, 32'h7FFF);
endtask

// Time commands; the frame model learns of each landing for its stale checks
task automatic servo_step(logic [63:0] delta);
  servo_write(REG_STEP_LO, delta[31:0]);
  servo_write(REG_STEP_HI, delta[63:32]);
  if (delta != 0) fmodel.step(apb.last.done_edge + 2, apb.last.done_edge + 2);
endtask

task automatic servo_load(logic [63:0] value);
  servo_write(REG_LOAD_LO, value[31:0]);
  servo_write(REG_LOAD_HI, value[63:32]);
  fmodel.step(apb.last.done_edge + 2, apb.last.done_edge + 2);
endtask

// Offset write; its step lands three clocks after the high word is on the
// path, so path names that clock, or 0 for the next free one
task automatic servo_offset(logic [63:0] value, longint unsigned path = 0);
  servo_write(REG_OFFSET_LO, value[31:0]);
  if (path != 0) clk_rst.before_edge(path - 1);
  servo_write(REG_OFFSET_HI, value[63:32]);
  if (path != 0)
    chk.check(apb.last.done_edge - 1 == path, $sformatf(
              "OFFSET_HI on the path in clock %0d, wanted %0d", apb.last.done_edge - 1, path));
  fmodel.host_write_offset(apb.last.done_edge - 1, value);
  frame_take_steps();
endtask

// Frames

// Schedule a frame whose 8-byte (or 4-byte) reference write makes a
// difference near e_target; returns the edge that samples its frame end
function automatic longint unsigned servo_frame_at(longint unsigned sof_edge,
                                                   longint signed e_target, bit four_byte = 1'b0,
                                                   int code_choice = -1);
  odc_datagram_t       dgs        [$];
  servo_frame_t        item;
  ts_t                 comp;
  ts_t                 written_ts;
  logic          [3:0] code;
  code = (code_choice < 0) ? 4'($urandom) : 4'(code_choice);
  comp = frame_predict_comp(sof_edge, code);
  written_ts = comp - ts_t'(e_target) - ts_t'(8'h80);
  item.sof_edge = sof_edge;
  item.written = written_ts[71:8];
  item.four_byte = four_byte;
  if (four_byte) item.written[63:32] = '0;
  item.comp = '0;
  item.comp_taken = 1'b0;
  dgs.push_back(frame_dg_write(REG_SYSTIME_LO, item.written, four_byte ? 4 : 8, 0));
  item.end_edge = frame_send(sof_edge, code, dgs, 12, 1'b1, servo_fpu);
  servo_frames.push_back(item);
  servo_last_end = item.end_edge;
  return item.end_edge;
endfunction

// First start of frame that keeps the spacing after the last frame end
function automatic longint unsigned servo_next_sof();
  longint unsigned sof;
  sof = tb_if.cycle + 8;
  if (sof < servo_last_end + 50) sof = servo_last_end + 50;
  return sof;
endfunction

// Frame starting soon; returns the clock in which its difference reaches the servo
task automatic servo_diff(longint signed e_target, output longint unsigned arrival,
                          input bit four_byte = 1'b0);
  void'(servo_frame_at(servo_next_sof(), e_target, four_byte));
  arrival = servo_arrival(servo_frames[$]);
endtask

// Read every servo register by datagram and compare each byte with the
// model's value when its group is read on the register path
task automatic servo_dg_reads(string what);
  odc_datagram_t          dgs      [$];
  longint unsigned        sof;
  longint unsigned        strobe   [$];
  logic            [11:0] addr     [$];
  int                     position;
  sof = servo_next_sof();
  position = 0;
  for (logic [11:0] group = REG_SERVO_STATUS; group <= REG_FREQ_ALARM; group += 12'h8) begin
    dgs.push_back(frame_dg_read(group, 8, position));
    for (int i = 0; i < 8; i++) begin
      strobe.push_back(sof + longint'(servo_fpu.byte_clock(position + i)));
      addr.push_back(group + 12'(i));
    end
    position += 8;
  end
  servo_last_end = frame_send(sof, 4'($urandom), dgs, position + 2, 1'b1, servo_fpu);
  foreach (strobe[k]) begin
    logic [63:0] group_data;
    longint unsigned path;
    int first;
    clk_rst.before_edge(strobe[k] + DG_RD_LATENCY);

    // The first byte of a group reads it on the path two clocks after its strobe
    first = k - int'(addr[k][2:0]);
    path = strobe[first] + 2;
    group_data = svmodel.peek_group(addr[k][11:3], path);
    if (addr[k] >= REG_FREQ_ALARM + 12'h4) group_data[63:32] = '0;
    chk.check_eq($sformatf("%s datagram read of 0x%03h", what, addr[k]), tb_if.dg_rdata,
                 group_data[8*addr[k][2:0]+:8]);
  end
endtask

// Datagram writes of servo registers are ignored and counted
task automatic servo_dg_writes(string what);
  odc_datagram_t   dgs [$];
  longint unsigned sof;
  sof = servo_next_sof();
  dgs.push_back(frame_dg_write(REG_HOST_TRIM, 64'h0000_0000_0012_3456, 4, 0));
  dgs.push_back(frame_dg_write(REG_SERVO_STATUS, 64'hFF, 1, 4));
  dgs.push_back(frame_dg_write(REG_FREQ_ALARM, 64'h7, 4, 5));
  servo_last_end = frame_send(sof, 4'($urandom), dgs, 12, 1'b1, servo_fpu);
  svmodel.irq_event_window(15'(1) << IRQ_DG_ERR, servo_last_end + 8);
  clk_rst.before_edge(servo_last_end + 10);
  servo_check_all({what, " after datagram writes"});
  for (logic [11:0] word = REG_SERVO_STATUS; word <= REG_FREQ_ALARM; word += 12'h4)
    servo_check(word, {what, " after datagram writes"});
  frame_check_reg({what, " DG_IGNORED"}, REG_DG_IGNORED);
endtask

// Check an update around its result clock a: the state before and after the
// decision, the trim before and after it is presented, and the time.
// Alternate reads fall on either side of each boundary.
task automatic servo_observe(longint unsigned a, string what);
  servo_read_phase++;
  if (servo_read_phase % 2 == 0) begin
    servo_check(REG_SERVO_STATUS, {what, " status in the decision clock"}, a + 1);
    servo_check(REG_TRIM, {what, " trim before"}, a + 5);
    servo_check(REG_TRIM, {what, " trim in its last clock"}, a + 8);
    servo_check(REG_IRQ_STATUS, {what, " IRQ_STATUS"}, a + 11);
  end else begin
    servo_check(REG_SERVO_STATUS, {what, " status after the decision"}, a + 2);
    servo_check(REG_IRQ_STATUS, {what, " IRQ_STATUS"}, a + 5);
    servo_check(REG_TRIM, {what, " trim when first read"}, a + 9);
    servo_check(REG_SERVO_STATUS, {what, " status with the frequency alarm"}, a + 12);
  end
  servo_check_time(what);
endtask

// Send a difference and check its update
task automatic servo_update(longint signed e_target, string what, bit four_byte = 1'b0);
  longint unsigned arrival;
  servo_diff(e_target, arrival, four_byte);
  clk_rst.before_edge(arrival - 2);
  chk.note($sformatf("%s: difference near %0d arrives in clock %0d", what, e_target, arrival));
  servo_observe(arrival, what);
endtask

// Set up

// Reset the block and the models
task automatic servo_setup(logic [14:0] irq_enable = SERVO_IRQ_BITS);
  if (svmodel == null)
    svmodel = new(NUM_PORTS, SYNC1_EN, NUM_LATCH, FINE_EN, HOLDOVER_EN, LOOP_DIFF_EN);
  if (servo_fpu == null) servo_fpu = new(42, 1'b0);
  servo_env_on = 1'b0;
  servo_irq_check_en = 1'b0;
  servo_frames.delete();
  servo_last_end = 0;
  frame_setup();
  svmodel.reset(frame_reset_edge);
  servo_env_on = 1'b1;
  servo_write(REG_IRQ_ENABLE, 32'(irq_enable));
  servo_irq_check_en = 1'b1;
endtask

task automatic servo_finish(string what);
  frame_finish();
  clk_rst.clocks(20);
  servo_check_all({what, " at the end"});
  chk.note($sformatf(
           "%0d differences applied, %0d stale, %0d updates and %0d moves in the model, %0d reads, o_irq compared in %0d clocks",
           servo_applied,
           servo_stale,
           svmodel.servo.updates,
           svmodel.servo.moves,
           servo_reads,
           servo_irq_checked
           ));
  chk.check(servo_irq_checked != 0, "o_irq compared with the model");
  servo_irq_check_en = 1'b0;
  servo_env_on = 1'b0;
endtask

// Program the servo registers
task automatic servo_program(logic [31:0] gain, logic [22:0] slew_acq, logic [22:0] slew_track,
                             logic [15:0] lock_count = 16, logic [23:0] ref_timeout = 24'h10_0000,
                             logic [15:0] lock_thresh = 512, logic [23:0] unlock_thresh = 25_600);
  servo_write(REG_SERVO_GAIN, gain);
  servo_write(REG_SLEW_ACQ, {9'b0, slew_acq});
  servo_write(REG_SLEW_TRACK, {9'b0, slew_track});
  servo_write(REG_LOCK_COUNT, {16'b0, lock_count});
  servo_write(REG_REF_TIMEOUT, {8'b0, ref_timeout});
  servo_write(REG_LOCK_THRESH, {16'b0, lock_thresh});
  servo_write(REG_UNLOCK_THRESH, {8'b0, unlock_thresh});
endtask

function automatic logic [31:0] servo_gain_word(int acq_p, int acq_i, int trk_p, int trk_i);
  return {3'b0, 5'(trk_i), 3'b0, 5'(trk_p), 3'b0, 5'(acq_i), 3'b0, 5'(acq_p)};
endfunction

// Trim as TRIM reads it now, from the block
task automatic servo_trim_now(output int signed value);
  logic [31:0] data;
  servo_read(REG_TRIM, "trim", 0, data);
  value = int'($signed(data));
endtask

task automatic servo_state_now(output logic [1:0] state);
  logic [31:0] data;
  servo_read(REG_SERVO_STATUS, "state", 0, data);
  state = data[1:0];
endtask

// Tests

// DR-2: from rest a node that is ahead slows down and one behind speeds up
task automatic servo_sign();
  longint signed e_list[$] = '{256, -512, 25_600, -25_600, 1, -256, 2_000_000, -2_000_000};
  foreach (e_list[k]) begin
    int signed trim_seen;
    longint unsigned arrival;
    servo_setup();
    servo_write(REG_CTRL, 32'h1);
    servo_diff(e_list[k], arrival);
    clk_rst.before_edge(arrival - 2);
    servo_observe(arrival, $sformatf("lone difference near %0d", e_list[k]));
    servo_trim_now(trim_seen);
    chk.note($sformatf("difference %0d from rest: trim %0d", servo_last_tdiff, trim_seen));
    chk.check(servo_last_tdiff != 0 && (e_list[k] > 0) == (servo_last_tdiff > 0),
              "difference of the intended sign");
    if (servo_last_tdiff > 0) chk.check(trim_seen < 0, "a node ahead slows down");
    else chk.check(trim_seen > 0, "a node behind speeds up");
    servo_finish("sign");
  end
endtask

// DR-7: gains at both ends of their range and differences that saturate
task automatic servo_gains();
  int p_list[$] = '{-16, 15, 0, -1, 9, 14};
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(servo_gain_word(15, 15, -16, -16), 23'h7F_FFFF, 23'h7F_FFFF, 16'd2);
  chk.note("acquire gains 15, track gains -16");
  servo_update(1_000, "p and i 15, small e");
  servo_update(-1_000, "p and i 15, small negative e");
  servo_update(2_000_000, "p and i 15, saturating shift");
  servo_update(200, "into track");
  servo_update(100, "track with -16");
  servo_update(-100, "track with -16, negative");
  servo_update(-60_000, "unlock, back to acquire with 15");

  chk.note("differences beyond the 32-bit range saturate TIME_DIFF");
  servo_update(64'sd1 <<< 40, "positive saturation");
  servo_update(-(64'sd1 <<< 40), "negative saturation");
  servo_update(64'sd1 <<< 33, "positive saturation, 8 bytes");
  servo_update(2_147_483_000, "near the largest e");

  foreach (p_list[a]) begin
    servo_write(REG_SERVO_GAIN, servo_gain_word(
                p_list[a],
                p_list[(a+1)%p_list.size()],
                p_list[(a+2)%p_list.size()],
                p_list[(a+3)%p_list.size()]
                ));
    servo_update((a % 2 == 0) ? 70_000 : -5_000_000, $sformatf("gains from %0d", p_list[a]));
    servo_update(-30, $sformatf("small e, gains from %0d", p_list[a]), a % 2 == 1);
  end
  servo_finish("gains");
endtask

// DR-6: in free-run a host trim write moves the trim by at most SLEW_ACQ per
// FREERUN_INTERVAL
task automatic servo_freerun();
  int signed previous;
  int signed seen;
  longint slew;
  longint interval;
  longint unsigned previous_clock;
  int signed targets[$] = '{2_000_000, -3_000_000, 4_194_303, -4_194_304, 77};
  servo_setup();
  slew = 40_000;
  interval = 60;
  servo_write(REG_SLEW_ACQ, slew);
  servo_write(REG_FREERUN_INTERVAL, interval);

  // Wait for the first move, 16,667 clocks after reset, so every target
  // below runs at the programmed interval
  chk.note($sformatf("first free-run move due in clock %0d", svmodel.servo.move_due));
  clk_rst.before_edge(svmodel.servo.move_due + 2);
  foreach (targets[k]) begin
    if (k == 3) servo_write(REG_TRIM_CLAMP, 1_500_000);
    if (k == 4) begin
      servo_write(REG_FREERUN_INTERVAL, 3);
      interval = FREERUN_MIN;
    end
    chk.note($sformatf("host trim %0d", targets[k]));
    servo_write(REG_HOST_TRIM, targets[k]);
    servo_trim_now(previous);
    previous_clock = apb.last.done_edge;
    for (int n = 0; n < 120; n++) begin
      longint moves_possible;
      clk_rst.clocks($urandom_range(interval));
      servo_trim_now(seen);

      // At most one move per interval, each by at most the slew limit
      moves_possible = (longint'(apb.last.done_edge - previous_clock) + interval - 1) / interval;
      chk.check(
          longint'(seen) - longint'(previous) <= moves_possible * slew &&
                longint'(previous) - longint'(seen) <= moves_possible * slew,
          $sformatf(
          "trim moved from %0d to %0d in %0d clocks",
          previous,
          seen,
          apb.last.done_edge - previous_clock
          ));
      chk.check(seen <= TRIM_CLAMP_MAX && seen >= -TRIM_CLAMP_MAX, "trim within 500 ppm");
      previous = seen;
      previous_clock = apb.last.done_edge;
      if (n % 16 == 0) servo_check_all("free-run");
    end
  end

  // The time follows every move, bit-exact
  servo_check_all("free-run end");
  chk.check(svmodel.servo.moves > 100, "free-run moves made");
  servo_finish("free-run");
endtask

// Lock counting, unlock, alarms with sticky bits, interrupts and masking
task automatic servo_lock();
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(32'h0208_0409, 161_000, 8_000, 16'd3, 24'h10_0000, 16'd512, 24'd25_600);
  servo_write(REG_PHASE_ALARM, 20_000);
  servo_write(REG_FREQ_ALARM, 100_000);
  servo_update(300, "enter acquire");
  servo_update(100, "small 1");
  servo_update(-100, "small 2");
  servo_update(700, "not small, count restarts");
  servo_update(-500, "small 1 again");
  servo_update(5, "small 2 again");
  servo_update(-5, "lock");
  servo_update(20_000, "large but under the unlock threshold");
  servo_update(-25_600, "at the unlock threshold");
  servo_update(30_000, "unlock and phase alarm");
  servo_check_all("after the unlock");

  // Clear the sticky bits, then mask the interrupts
  servo_clear_status();
  servo_check_all("after the clear");
  servo_write(REG_IRQ_ENABLE, 32'(15'(1) << IRQ_LOCK));
  servo_update(-40_000, "phase alarm masked");
  servo_update(100, "small");
  servo_update(100, "small");
  servo_update(100, "lock, interrupt enabled");
  servo_write(REG_IRQ_ENABLE, 32'(SERVO_IRQ_BITS));
  servo_check_all("unmasked");
  servo_clear_status();

  // Lock count of zero acts as one, and a frequency alarm from a large trim
  servo_write(REG_LOCK_COUNT, 0);
  servo_update(2_000_000, "unlock with a large trim");
  servo_update(10, "relock with a count of zero");
  servo_write(REG_FREQ_ALARM, 0);
  servo_update(-10, "frequency alarm at zero");
  servo_write(REG_PHASE_ALARM, 32'hFFFF_FFFF);
  servo_write(REG_FREQ_ALARM, 23'h7F_FFFF);
  servo_update(64'sd1 <<< 40, "reset limits never alarm");

  // A clear in the clock that sets the bit leaves it set
  servo_write(REG_PHASE_ALARM, 1_000);
  for (int k = 0; k < 4; k++) begin
    longint unsigned arrival;
    servo_clear_status();
    servo_diff((k % 2 == 0) ? 40_000 : -40_000, arrival);
    if (k < 2) begin
      clk_rst.before_edge(arrival + longint'(k));
      servo_write(REG_SERVO_STATUS, 32'h10);
    end else begin
      clk_rst.before_edge(arrival + longint'(k) - 1);
      servo_write(REG_IRQ_STATUS, 32'(1) << IRQ_PHASE_ALARM);
    end
    servo_check_all($sformatf("clear %0d clocks after the result", k + 1));
  end
  servo_dg_reads("locked");
  servo_dg_writes("locked");
  chk.check(servo_track_seen, "track reached");
  servo_finish("lock");
endtask

// Frame whose difference is exactly e: DELAY takes the fraction that makes
// the compensated time of the frame end in the fraction that e needs
task automatic servo_diff_exact(longint signed e, output longint unsigned arrival);
  longint unsigned sof;
  logic      [3:0] code;
  ts_t             t0;
  logic     [31:0] delay_value;
  logic     [31:0] seen;
  ts_t             diff;
  sof  = servo_next_sof() + 10;
  code = 4'($urandom);
  t0   = frame_predict_comp(sof, code) + ts_t'(fmodel.delay);
  delay_value = {fmodel.delay[31:8], t0[7:0] - 8'(e + 128)};
  frame_write_delay(delay_value);
  void'(servo_frame_at(sof, e, 1'b0, code));
  arrival = servo_arrival(servo_frames[$]);
  clk_rst.before_edge(sof + 2);
  diff = odc_frame_model::tdiff_job(fmodel.frame_comp, servo_frames[$].written, 1'b0);
  seen = odc_frame_model::saturate32(diff);
  chk.check(longint'($signed(seen)) == e, $sformatf(
            "difference exactly %0d as planned, seen %0d", e, $signed(seen)));
endtask

// Thresholds and alarm limits equal to |e| and one unit either side of it.
// The thresholds hold whole nanoseconds and the phase limit reads 255 in its
// fraction, so each difference is placed on one of those values.
task automatic servo_bounds();
  longint unsigned arrival;
  longint trim_abs;
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(32'h0208_0409, 161_000, 8_000, 16'd1, 24'h10_0000);
  servo_update(-3_000, "acquire");
  for (int k = 0; k < 2; k++) begin
    chk.note(k == 0 ? "lock threshold equal to |e|, phase limit one below" :
                      "lock threshold one above |e|, phase limit equal");
    servo_diff_exact(-(512 - k), arrival);
    servo_write(REG_LOCK_THRESH, 512);
    servo_write(REG_PHASE_ALARM, 256);
    clk_rst.before_edge(arrival - 2);
    servo_observe(arrival, "lock threshold");
  end
  for (int k = 0; k < 2; k++) begin
    chk.note(k == 0 ? "unlock threshold equal to |e|" : "unlock threshold one below |e|");
    servo_diff_exact(-(5_120 + k), arrival);
    servo_write(REG_UNLOCK_THRESH, 5_120);
    clk_rst.before_edge(arrival - 2);
    servo_observe(arrival, "unlock threshold");
  end
  for (int k = 0; k < 2; k++) begin
    chk.note(k == 0 ? "frequency limit equal to |trim|" : "frequency limit one below |trim|");
    servo_diff(-(9_000 + k * 400), arrival);

    // Take the update's trim from the model once it is decided
    clk_rst.before_edge(arrival + 4);
    trim_abs = svmodel.servo.writes[$].result.trim;
    if (trim_abs < 0) trim_abs = -trim_abs;
    servo_write(REG_FREQ_ALARM, trim_abs - k);
    servo_check_all("frequency limit");
  end
  servo_finish("bounds");
endtask

// Reference lost into holdover with the trim frozen, or into free-run when
// holdover is not built, and back to acquire at the next difference
task automatic servo_holdover();
  int signed frozen;
  int signed seen;
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(32'h0208_0409, 161_000, 8_000, 16'd2, 24'd3_000);
  servo_write(REG_FREERUN_INTERVAL, 50);
  servo_write(REG_HOST_TRIM, 23'h7F_0000);
  servo_update(-40_000, "enter acquire");
  servo_update(100, "small");
  servo_update(100, "lock");
  servo_update(-30, "track");
  chk.note($sformatf("no difference for %0d clocks", 3_000));
  servo_check(REG_SERVO_STATUS, "state in the clock of the loss", servo_last_arrival + 3_000 + 1);
  servo_check(REG_SERVO_STATUS, "state after the loss", servo_last_arrival + 3_000 + 4);
  servo_check_all("lost");
  servo_trim_now(frozen);
  for (int n = 0; n < 10; n++) begin
    clk_rst.clocks(200);
    servo_trim_now(seen);
    if (HOLDOVER_EN) chk.check(seen == frozen, $sformatf("trim frozen in holdover: %0d", seen));
  end
  servo_check_all("holdover");
  servo_dg_reads("after the loss");
  if (HOLDOVER_EN) chk.check(servo_holdover_seen, "holdover reached");
  else chk.check(!servo_holdover_seen, "no holdover without HOLDOVER_EN");
  servo_update(500, "reference back");
  servo_update(-200, "small");
  servo_update(100, "lock again");

  // Lost again from acquire, then a step returns to acquire
  servo_write(REG_REF_TIMEOUT, 700);
  servo_update(90_000, "unlock");
  servo_check(REG_SERVO_STATUS, "first clock after the loss", servo_last_arrival + 700 + 2);
  servo_check_all("lost from acquire");
  servo_step(64'd1_000);
  clk_rst.clocks(6);
  servo_check_all("step after the loss");
  clk_rst.clocks(750);
  servo_check_all("lost after the step");
  servo_finish("holdover");
endtask

// Trim as TRIM reads it now, after an update, and its move within the slew limit
task automatic servo_slew_update(longint signed e_target, string what, int signed slew,
                                 output int signed moved);
  int signed trim_before;
  int signed trim_after;
  servo_trim_now(trim_before);
  servo_update(e_target, what);
  servo_trim_now(trim_after);
  moved = trim_after - trim_before;
  chk.check(moved <= slew && moved >= -slew, $sformatf(
            "%s: trim moves from %0d to %0d, within the slew limit %0d", what, trim_before, trim_after, slew));
endtask

// Reference lost for 1,000 cycles of 31.25 us. The reference steps its time
// 1 us ahead at about cycle 500, so the first difference back is 1 us behind.
// Holdover freezes the trim over the whole loss, and without holdover the
// loss leads to free-run, where the trim moves toward HOST_TRIM.
task automatic servo_holdover_long();
  localparam longint unsigned TIMEOUT = 64'h10_0000;
  localparam longint unsigned LOSS_CLOCKS = 16_666_667;
  localparam longint unsigned STEP_CLOCKS = 8_333_333;
  localparam longint unsigned SAMPLE_CLOCKS = 100_000;
  localparam int signed SLEW_ACQ = 161_000;
  localparam int signed SLEW_TRACK = 8_000;
  localparam int signed HOST_TARGET = -2_000_000;
  localparam longint signed REFERENCE_STEP = -256_000;
  longint unsigned last;
  longint unsigned back;
  logic      [1:0] lost_state;
  logic     [31:0] data;
  logic      [1:0] state;
  int signed       frozen;
  int signed       seen;
  int signed       moved;
  longint signed   distance;
  longint signed   distance_prev;
  int unsigned     samples;
  bit              stepped;
  lost_state = HOLDOVER_EN ? SERVO_HOLDOVER : SERVO_FREE_RUN;

  // Lock with the reset timeout
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(32'h0208_0409, SLEW_ACQ, SLEW_TRACK, 16'd2, 24'(TIMEOUT));
  servo_write(REG_HOST_TRIM, 32'(HOST_TARGET));
  servo_update(-40_000, "enter acquire");
  servo_update(100, "small");
  servo_update(100, "lock");
  servo_update(-30, "track");
  servo_state_now(state);
  chk.check(state == SERVO_TRACK, $sformatf("track before the loss, state %0d", state));
  servo_clear_status();
  servo_trim_now(frozen);

  // Lost one timeout after the decision clock of the last difference
  last = servo_last_arrival;
  chk.note($sformatf("last difference in clock %0d, no difference for %0d clocks", last,
                     LOSS_CLOCKS));
  servo_read(REG_SERVO_STATUS, "state before the loss", last + TIMEOUT - 1, data);
  chk.check(data[1:0] == SERVO_TRACK && !data[6], $sformatf(
            "still track without REF_LOST before the loss: 0x%02h", data[7:0]));
  servo_read(REG_SERVO_STATUS, "state after the loss", last + TIMEOUT + 2, data);
  chk.check(data[1:0] == lost_state && data[6], $sformatf(
            "state %0d with REF_LOST from the clock after the loss: 0x%02h", lost_state,
            data[7:0]));
  servo_read(REG_IRQ_STATUS, "IRQ_STATUS after the loss", last + TIMEOUT + 5, data);
  chk.check(data[IRQ_REF_LOST], $sformatf("IRQ_REF_LOST after the loss: 0x%04h", data));
  chk.check(tb_if.irq === 1'b1, "o_irq high after the loss");
  servo_check_all("lost");

  // Sample the trim and the state through the loss
  back = last + LOSS_CLOCKS;
  distance_prev = longint'(frozen) - longint'(HOST_TARGET);
  if (distance_prev < 0) distance_prev = -distance_prev;
  samples = 0;
  stepped = 1'b0;
  while (tb_if.cycle + SAMPLE_CLOCKS + 100 < back) begin
    clk_rst.clocks(SAMPLE_CLOCKS - 20);
    if (!stepped && tb_if.cycle >= last + STEP_CLOCKS) begin
      chk.note($sformatf("reference steps 1 us ahead in clock %0d", tb_if.cycle));
      stepped = 1'b1;
    end
    servo_state_now(state);
    servo_trim_now(seen);
    samples++;
    chk.check(state == lost_state, $sformatf(
              "state %0d in clock %0d of the loss, expected %0d", state, tb_if.cycle - last,
              lost_state));
    if (HOLDOVER_EN) begin
      chk.check(seen == frozen, $sformatf(
                "trim frozen at %0d in clock %0d of the loss: %0d", frozen, tb_if.cycle - last,
                seen));
    end else begin
      distance = longint'(seen) - longint'(HOST_TARGET);
      if (distance < 0) distance = -distance;
      chk.check(distance <= distance_prev, $sformatf(
                "trim %0d moves toward HOST_TRIM in clock %0d of the loss", seen,
                tb_if.cycle - last));
      distance_prev = distance;
    end
    if (samples % 20 == 0)
      chk.note($sformatf("%0d clocks into the loss, trim %0d", tb_if.cycle - last, seen));
  end
  chk.check(stepped && samples + 2 >= (LOSS_CLOCKS - TIMEOUT) / SAMPLE_CLOCKS, $sformatf(
            "%0d trim samples over the loss, reference step taken", samples));
  if (!HOLDOVER_EN) chk.check(seen == HOST_TARGET, "free-run trim at HOST_TRIM by the end");
  servo_check_all("end of the loss");
  servo_dg_reads("end of the loss");

  // Return with the reference's step, then relock
  clk_rst.before_edge(back - 8);
  servo_slew_update(REFERENCE_STEP, "reference back with a 1 us step", SLEW_ACQ, moved);
  chk.check(servo_last_arrival >= back, $sformatf(
            "first difference back %0d clocks after the last", servo_last_arrival - last));
  chk.check(servo_last_tdiff <= -500 * 256 && servo_last_tdiff > REFERENCE_STEP - 512, $sformatf(
            "difference back of about 1 us: %0d", servo_last_tdiff));
  chk.check(moved != 0, "trim moves at the first difference back");
  servo_state_now(state);
  chk.check(state == SERVO_ACQUIRE, $sformatf("acquire after the return, state %0d", state));
  servo_slew_update(-300, "small", SLEW_ACQ, moved);
  servo_slew_update(200, "lock", SLEW_TRACK, moved);
  servo_state_now(state);
  chk.check(state == SERVO_TRACK, $sformatf("track after the relock, state %0d", state));
  servo_slew_update(-50, "track", SLEW_TRACK, moved);
  servo_slew_update(80, "track", SLEW_TRACK, moved);
  servo_check_all("relocked");
  chk.check(servo_track_seen, "track reached");
  chk.check(servo_holdover_seen == HOLDOVER_EN, "holdover reached exactly when it is built");
  servo_finish("long holdover");
endtask

// CTRL.REFERENCE and CTRL.SERVO_EN changed in mid-run, and a host step while tracking
task automatic servo_ctrl();
  longint unsigned arrival;
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(32'h0208_0409, 161_000, 8_000, 16'd2, 24'd20_000);
  servo_write(REG_FREERUN_INTERVAL, 40);
  servo_write(REG_HOST_TRIM, 500_000);
  servo_update(-50_000, "acquire");
  servo_update(-20, "small");
  servo_update(-10, "lock");
  servo_check_all("tracking");

  chk.note("reference set while tracking");
  servo_write(REG_CTRL, 32'h3);
  clk_rst.clocks(2);
  servo_check_all("reference");
  servo_update(-30_000, "difference on the reference node");
  clk_rst.clocks(300);
  servo_check_all("reference moves toward the host trim");
  servo_write(REG_CTRL, 32'h1);
  servo_check_all("servo enabled again waits");
  servo_update(-800, "back to acquire");
  servo_update(-50, "small");
  servo_update(-50, "lock");

  chk.note("host step while tracking");
  servo_step(64'd5_000);
  clk_rst.clocks(2);
  servo_check_all("after the step");
  servo_update(-40, "acquire after the step");

  chk.note("servo disabled in mid-run");
  servo_write(REG_CTRL, 32'h0);
  servo_check_all("disabled");
  servo_update(10_000, "difference while disabled");
  servo_write(REG_FREERUN_INTERVAL, 8);
  for (int k = 0; k < 4; k++) servo_update(2_000 * k - 3_000, "difference during a move");
  servo_write(REG_FREERUN_INTERVAL, 40);
  servo_step(-64'sd3);
  servo_check_all("step while disabled");
  servo_write(REG_CTRL, 32'h1);
  servo_step(64'd2);
  servo_check_all("step while enabled in free-run");
  servo_update(1_000, "difference after the step");

  chk.note("reference set in the clock before a result");
  servo_diff(-2_000, arrival);
  clk_rst.before_edge(arrival - 2);
  servo_write(REG_CTRL, 32'h3);
  servo_write(REG_CTRL, 32'h1);
  servo_check_all("reference around the result");
  servo_update(-900, "acquire again");
  servo_diff(-2_000, arrival);
  clk_rst.before_edge(arrival - 1);
  servo_write(REG_CTRL, 32'h0);
  servo_check_all("servo disabled in the result clock");

  // The reference bit of the result clock decides whether the servo gets it
  chk.note("reference cleared in the clock after a result");
  servo_write(REG_CTRL, 32'h3);
  servo_diff(-2_000, arrival);
  clk_rst.before_edge(arrival - 1);
  servo_write(REG_CTRL, 32'h1);
  servo_check_all("reference cleared after the result");
  servo_update(-2_000, "next difference");
  servo_finish("control");
endtask

// DR-11: a reference node and a follower with the servo disabled, each given
// a time load and an offset write, stay in free-run and never reach holdover
task automatic servo_dr11();
  logic [31:0] ctrl_values[2] = '{32'h3, 32'h0};
  logic [ 1:0] state;
  foreach (ctrl_values[k]) begin
    servo_setup();
    servo_write(REG_REF_TIMEOUT, 500);
    servo_write(REG_CTRL, ctrl_values[k]);
    chk.note(k == 0 ? "reference node" : "follower with the servo disabled");
    servo_load(64'h0000_0001_2345_6789);
    clk_rst.clocks(8);
    servo_check_all("after the load");
    servo_offset(64'd40_000);
    servo_check_all("after the offset write");
    servo_update(3_000, "difference");
    clk_rst.clocks(1_200);
    servo_check_all("after the timeout");
    servo_state_now(state);
    chk.check(state == SERVO_FREE_RUN, $sformatf("free-run after the timeout, state %0d", state));
    chk.check(svmodel.servo.state == SERVO_FREE_RUN, "model in free-run");
    chk.check(!servo_holdover_seen, "holdover never reached");
    servo_finish("DR-11");
  end
  servo_holdover_seen = 1'b0;
endtask

// Steps and control changes in every clock around an update: a difference
// dropped by a step in its decision clock, updates discarded while they run.
// Each case starts from reset, so one disagreement does not carry over.
task automatic servo_meet_start();
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(32'h0208_0409, 161_000, 8_000, 16'd100, 24'h10_0000);
  servo_update(-30_000, "acquire");
endtask

// Trim on both sides of the clock it is presented, then the time
task automatic servo_meet_observe(longint unsigned a, string what);
  if (tb_if.cycle + 2 <= a + 9) servo_check(REG_TRIM, {what, " trim when first read"}, a + 9);
  servo_check_all(what);
endtask

// A host step landing offset clocks after the clock in which a difference
// reaches the servo
task automatic servo_meet_step(int offset);
  longint unsigned arrival;
  servo_meet_start();
  servo_diff(-20_000 + offset * 1_000, arrival);
  chk.note($sformatf(
           "step landing in clock %0d, %0d clocks after the result in clock %0d",
           arrival + longint'(offset),
           offset,
           arrival
           ));

  // A host step lands three clocks after its high-word write is on the path
  clk_rst.before_edge(arrival + longint'(offset) - 7);
  servo_step(64'd100 + longint'(offset));
  if (offset <= 1) servo_observe(arrival, $sformatf("step at %0d", offset));
  else servo_meet_observe(arrival, $sformatf("step at %0d", offset));
  clk_rst.clocks(20);
  servo_check_all("after");
  servo_finish("meet");
endtask

// A step in the result clock itself, with its neighbours
task automatic servo_step_result();
  for (int offset = -1; offset <= 1; offset++) servo_meet_step(offset);
endtask

task automatic servo_meet();
  longint unsigned arrival;
  for (int offset = -2; offset <= 9; offset++) if (offset != 0) servo_meet_step(offset);
  for (int offset = 2; offset <= 6; offset += 2) begin
    servo_meet_start();
    chk.note($sformatf(
             "first update after a step from free-run, discarded by a step %0d clocks after its result",
             offset
             ));
    servo_write(REG_CTRL, 32'h0);
    servo_write(REG_HOST_TRIM, 23'h10_0000);
    servo_write(REG_FREERUN_INTERVAL, 8);
    clk_rst.clocks(60);
    servo_write(REG_SLEW_ACQ, 23'h7F_FFFF);
    servo_write(REG_CTRL, 32'h1);
    servo_step(64'd7);
    servo_diff(9_000, arrival);
    clk_rst.before_edge(arrival + longint'(offset) - 7);
    servo_step(64'd9);
    servo_meet_observe(arrival, "discarded first update");
    servo_update(-300, "update after the discarded one");
    servo_update(-300, "second update");
    servo_finish("meet");
  end
  for (int offset = 0; offset <= 8; offset++) begin
    servo_meet_start();
    chk.note($sformatf("servo disabled %0d clocks after the result", offset));
    servo_diff(15_000 - offset * 1_000, arrival);
    clk_rst.before_edge(arrival + longint'(offset) - 2);
    servo_write(REG_CTRL, 32'h0);
    servo_write(REG_CTRL, 32'h1);
    servo_meet_observe(arrival, $sformatf("control at %0d", offset));
    servo_update(-100, "back to acquire");
    servo_finish("meet");
  end
endtask

// Offset steps with the servo enabled on a follower. An OFFSET write on the
// path in clock w steps the time in clock w + 3, so each case places the high
// word to land the step strobe in a chosen clock.

// Offset step by delta ns with its strobe in clock strobe
task automatic servo_offset_step_at(longint signed delta, longint unsigned strobe, string what);
  chk.note($sformatf("%s: offset step of %0d ns landing in clock %0d", what, delta, strobe));
  servo_offset(fmodel.offset + 64'(delta), strobe - 3);
endtask

// Frame with a reference write at a chosen start; returns its delivery clock
function automatic longint unsigned servo_frame_arrival(longint unsigned sof,
                                                        longint signed e_target,
                                                        bit four_byte = 1'b0);
  void'(servo_frame_at(sof, e_target, four_byte));
  return servo_arrival(servo_frames[$]);
endfunction

// State and trim in the clocks that are still ahead, then every register
// of the case once the difference has settled
task automatic servo_offset_observe(longint unsigned a, string what);
  if (tb_if.cycle + 2 <= a + 2)
    servo_check(REG_SERVO_STATUS, {what, " status after the decision"}, a + 2);
  if (tb_if.cycle + 2 <= a + 9) servo_check(REG_TRIM, {what, " trim when first read"}, a + 9);
  if (tb_if.cycle + 2 <= a + 12)
    servo_check(REG_SERVO_STATUS, {what, " status with the frequency alarm"}, a + 12);
  if (tb_if.cycle + 1 < a + 20) clk_rst.before_edge(a + 20);
  servo_check_all(what);
  frame_check_reg({what, " TIME_DIFF"}, REG_TIME_DIFF);
  frame_check_reg({what, " DG_STATUS"}, REG_DG_STATUS);
  frame_clear_dg_status();
endtask

// Follower in acquire with a long lock count, so every case starts alike
task automatic servo_offset_start();
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_program(32'h0208_0409, 161_000, 8_000, 16'd100, 24'h10_0000);
  servo_write(REG_PHASE_ALARM, 60_000);
  servo_write(REG_FREQ_ALARM, 300_000);
  servo_update(-30_000, "acquire");
endtask

// An offset step meeting a difference: before the frame, inside it, at its
// end, on the way to the servo, in its delivery clock and in the clock the
// monitor decides it. A datagram OFFSET write in the frame of the reference
// write drops its difference unless it leaves OFFSET as it was.
task automatic servo_offset_diff();
  string names[$] = '{"before the start of frame", "at the start of frame", "in mid-frame",
                      "at the frame end", "after the frame end", "before the delivery clock",
                      "in the delivery clock", "in the decision clock"};
  foreach (names[k]) begin
    longint unsigned sof;
    longint unsigned a;
    longint unsigned strobe;
    servo_offset_start();
    sof = tb_if.cycle + 30;
    a = servo_frame_arrival(sof, 4_000 - k * 1_000, k % 2 == 1);
    case (k)
      0: strobe = sof - 1;
      1: strobe = sof;
      2: strobe = sof + 20;
      3: strobe = servo_last_end;
      4: strobe = servo_last_end + 1;
      5: strobe = a - 1;
      6: strobe = a;
      default: strobe = a + 1;
    endcase
    servo_offset_step_at((k % 2 == 0) ? 5 : -3, strobe, names[k]);
    servo_offset_observe(a, {"offset step ", names[k]});
    servo_update(-200, "next difference");
    servo_finish("offset and difference");
  end

  // Datagram OFFSET commits in the frame of the reference write
  for (int k = 0; k < 3; k++) begin
    odc_datagram_t   dgs [$];
    servo_frame_t    item;
    ts_t             comp;
    ts_t             written_ts;
    logic            [3:0] code;
    logic            [63:0] new_offset;
    longint unsigned sof;
    servo_offset_start();
    new_offset = (k == 2) ? fmodel.offset : fmodel.offset + 64'(7 * (k + 1));
    chk.note($sformatf("datagram OFFSET write of %0d ns in the frame of a reference write%s",
                       new_offset, k == 1 ? ", with DELAY" : ""));
    sof = servo_next_sof();
    code = 4'($urandom);
    comp = frame_predict_comp(sof, code);
    written_ts = comp - ts_t'(2_000) - ts_t'(8'h80);
    item.sof_edge = sof;
    item.written = written_ts[71:8];
    item.four_byte = 1'b0;
    item.comp = '0;
    item.comp_taken = 1'b0;
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, item.written, 8, 0));
    dgs.push_back(frame_dg_write(REG_OFFSET_LO, new_offset, 8, 10));
    if (k == 1) dgs.push_back(frame_dg_write(REG_DELAY, 64'(fmodel.delay), 4, 20));
    item.end_edge = frame_send(sof, code, dgs, 26, 1'b1, servo_fpu);
    servo_frames.push_back(item);
    servo_last_end = item.end_edge;

    // The commit is on the path two clocks after the frame end, three after a
    // DELAY commit, and the host model learns of it as a datagram write
    svmodel.dg_queue(item.end_edge + ((k == 1) ? 3 : 2), odc_host_model::DG_OFFSET, new_offset,
                     8'hFF);
    servo_offset_observe(servo_arrival(item), "datagram OFFSET write with a reference write");
    servo_update(-200, "next difference");
    servo_finish("datagram offset and difference");
  end
endtask

// An offset step while an update runs, in every clock from the decision to
// one after its trim is presented, and a step that meets a free-run move
task automatic servo_offset_update();
  for (int offset = 2; offset <= 9; offset++) begin
    longint unsigned a;
    servo_offset_start();
    a = servo_frame_arrival(tb_if.cycle + 30, 20_000 - offset * 3_000);
    servo_offset_step_at((offset % 2 == 0) ? -4 : 6, a + longint'(offset),
                         $sformatf("%0d clocks after the delivery clock", offset));
    servo_offset_observe(a, $sformatf("offset step at %0d", offset));
    servo_update(-500, "update after the step");
    servo_update(-300, "second update");
    servo_finish("offset during an update");
  end

  // Enabled follower still in free-run: an offset step enters acquire and
  // discards the move in flight, and the first update starts from -trim
  for (int offset = 0; offset < 8; offset += 3) begin
    longint unsigned move_clock;
    servo_setup();
    servo_write(REG_HOST_TRIM, 23'h08_0000);
    servo_write(REG_SLEW_ACQ, 20_000);
    servo_write(REG_FREERUN_INTERVAL, 8);
    servo_write(REG_CTRL, 32'h1);
    clk_rst.clocks(40);
    move_clock = svmodel.servo.move_due;
    while (move_clock < tb_if.cycle + 12) move_clock += 8;
    chk.note($sformatf("free-run move decided in clock %0d, offset step %0d clocks later",
                       move_clock, offset));
    servo_offset_step_at(-9, move_clock + longint'(offset), "free-run move in flight");
    clk_rst.clocks(12);
    servo_check_all($sformatf("step %0d clocks after a move", offset));
    servo_update(-2_000, "first update after the step");
    servo_update(1_000, "second update");
    servo_finish("offset during a move");
  end
endtask

// An offset step around the loss of the reference: one clock before, in the
// clock of the loss, after it, and later in holdover (or in free-run when
// holdover is not built)
task automatic servo_offset_holdover();
  localparam int TIMEOUT = 600;
  for (int offset = -1; offset <= 2; offset++) begin
    longint unsigned lost;
    servo_setup();
    servo_write(REG_CTRL, 32'h1);
    servo_program(32'h0208_0409, 161_000, 8_000, 16'd2, TIMEOUT);
    servo_update(-40_000, "enter acquire");
    servo_update(100, "small");
    servo_update(100, "lock");
    servo_update(-30, "track");

    // The loss is decided R clocks after the decision clock of the last update
    lost = servo_last_arrival + 1 + TIMEOUT;
    servo_offset_step_at((offset % 2 == 0) ? 11 : -11, (offset == 2) ? lost + 300 : lost + longint'(offset),
                         $sformatf("reference lost in clock %0d", lost));
    servo_check(REG_SERVO_STATUS, "state after the step", tb_if.cycle + 4);
    servo_check_all("after the step");
    servo_check(REG_SERVO_STATUS, "state one timeout after the step",
                servo_last_arrival + 1 + 2 * TIMEOUT + 320);
    servo_check_all("one timeout after the step");
    servo_update(-700, "reference back");
    servo_update(-100, "next");
    servo_finish("offset and holdover");
  end
endtask

// Differences close to the closest spacing the byte interface allows (bytes
// on consecutive clocks, the frame end in the clock after the last byte, 42
// clocks from a start of frame to its first byte and from a frame end to the
// next start): each update runs to its end and nothing is dropped
task automatic servo_spacing();
  longint unsigned sof;
  longint unsigned end_edge;
  servo_setup();
  servo_write(REG_CTRL, 32'h1);
  servo_write(REG_LOCK_COUNT, 3);
  sof = servo_next_sof();
  for (int k = 0; k < 16; k++) begin
    servo_frame_t item;
    ts_t comp;
    ts_t written_ts;
    odc_slot_t slot;
    comp = frame_predict_comp(sof, 4'd3);
    written_ts = comp - ts_t'(k * 300 - 2_000) - ts_t'(8'h80);
    item.sof_edge = sof;
    item.written = {32'h0, written_ts[39:8]};
    item.four_byte = 1'b1;
    item.comp_taken = 1'b0;
    frame_put_sof(0, sof, 4'd3);
    for (int b = 0; b < 4; b++) begin
      slot = '{
          at: 0,
          frame_end: 1'b0,
          ok: 1'b0,
          addr: REG_SYSTIME_LO + 12'(b),
          rd: 1'b0,
          wr: 1'b1,
          wdata: item.written[8*b+:8]
      };
      frame_put_slot(sof + 42 + b, slot);
    end
    slot = '{at: 0, frame_end: 1'b1, ok: 1'b1, addr: '0, rd: 1'b0, wr: 1'b0, wdata: 8'h00};
    end_edge = sof + 46;
    frame_put_slot(end_edge, slot);
    item.end_edge = end_edge;
    servo_frames.push_back(item);
    sof = end_edge + 42;
  end
  chk.note($sformatf("16 differences %0d clocks apart", 88));
  clk_rst.before_edge(end_edge + odc_frame_model::TDIFF_DELIVERY + 20);
  servo_check_all("after close differences");
  chk.check(svmodel.servo.dropped == 0, "no difference dropped at the byte-interface spacing");
  chk.check(svmodel.servo.updates >= 16, "every difference updated");
  servo_finish("spacing");
endtask

// Random differences, gains, clamps, slews, control changes, host and offset steps, with
// reset in mid-run
task automatic servo_random();
  int unsigned ops;
  int unsigned resets;
  if (!$value$plusargs("OPS=%d", ops)) ops = 400;
  resets = 0;
  servo_setup(15'($urandom) | SERVO_IRQ_BITS);
  servo_write(REG_CTRL, 32'h1);
  for (int unsigned n = 0; n < ops; n++) begin
    int unsigned   pick;
    longint signed e;
    pick = $urandom_range(99);
    case ($urandom_range(
        6
    ))
      0: e = longint'($urandom_range(1_000)) - 500;
      1: e = longint'($urandom_range(60_000)) - 30_000;
      2: e = longint'($signed($urandom));
      3: e = (longint'($urandom_range(1)) * 2 - 1) * (64'sd1 <<< $urandom_range(41, 31));
      default: e = longint'($urandom_range(8_000)) - 4_000;
    endcase
    if (pick >= 45) chk.note($sformatf("random %0d: operation %0d", n, pick));
    if (pick < 45) begin
      servo_update(e, $sformatf("random %0d", n), $urandom_range(3) == 0);
    end else if (pick < 55) begin
      longint unsigned arrival;
      servo_diff(e, arrival);
      clk_rst.clocks($urandom_range(400));
    end else if (pick < 62) begin
      servo_write(REG_SERVO_GAIN, $urandom & 32'h1F1F_1F1F);
    end else if (pick < 66) begin
      servo_write(REG_TRIM_CLAMP, ($urandom_range(3) == 0) ? $urandom : $urandom_range(4_200_000));
    end else if (pick < 70) begin
      servo_write(($urandom_range(1) == 0) ? REG_SLEW_ACQ : REG_SLEW_TRACK, ($urandom_range(3
                  ) == 0) ? $urandom : $urandom_range(200_000));
    end else if (pick < 74) begin
      servo_write(REG_LOCK_COUNT, $urandom_range(6));
      servo_write(REG_LOCK_THRESH, 256 + $urandom_range(3_000));
      servo_write(REG_UNLOCK_THRESH, $urandom_range(100_000));
    end else if (pick < 78) begin
      servo_write(REG_REF_TIMEOUT, ($urandom_range(3) == 0) ? $urandom_range(9) : $urandom_range(
                  4_000));
      servo_write(REG_FREERUN_INTERVAL, $urandom_range(300));
    end else if (pick < 81) begin
      servo_write(REG_HOST_TRIM, $urandom);
    end else if (pick < 84) begin
      servo_write(REG_PHASE_ALARM, $urandom_range(100_000));
      servo_write(REG_FREQ_ALARM, $urandom_range(4_500_000));
    end else if (pick < 89) begin
      servo_write(REG_CTRL, ($urandom_range(2) == 0) ? $urandom_range(3) : 1);
    end else if (pick < 92) begin
      if ($urandom_range(1) == 0) servo_step(longint'($urandom_range(2_000)) - 1_000);
      else servo_offset(fmodel.offset + 64'(longint'($urandom_range(2_000)) - 1_000));
    end else if (pick < 95) begin
      servo_write(REG_SERVO_STATUS, $urandom);
      servo_write(REG_IRQ_STATUS, $urandom);
      servo_write(REG_IRQ_ENABLE, 15'($urandom) | SERVO_IRQ_BITS);
    end else if (pick < 99) begin
      clk_rst.clocks($urandom_range(5_000));
      servo_check_all("after a wait");
    end else if (resets < 2) begin
      // Reset while an update runs
      longint unsigned arrival;
      servo_diff(e, arrival);
      clk_rst.before_edge(arrival + $urandom_range(10));
      chk.note("reset in mid-run");
      servo_setup(15'($urandom) | SERVO_IRQ_BITS);
      servo_write(REG_CTRL, 32'h1);
      resets++;
    end
  end

  // Close with a lock when the random operations left the monitor short of track
  if (!servo_track_seen) begin
    chk.note("track not reached by the random operations: closing with a lock");
    servo_write(REG_CTRL, 32'h1);
    servo_program(32'h0208_0409, 161_000, 8_000, 16'd3);
    for (int n = 0; n < 8 && !servo_track_seen; n++)
      servo_update((n % 2 == 0) ? 64'sd100 : -64'sd100, $sformatf("closing lock %0d", n));
  end
  servo_finish("random");
  chk.note($sformatf(
           "%0d resets in mid-run, track %s, holdover %s, %0d dropped in the model",
           resets,
           servo_track_seen ? "reached" : "not reached",
           servo_holdover_seen ? "reached" : "not reached",
           svmodel.servo.dropped
           ));
  chk.check(servo_track_seen, "track reached");
  chk.check(servo_holdover_seen == HOLDOVER_EN, "holdover reached exactly when it is built");
endtask

task automatic run_servo_test(string name, output bit found);
  found = 1'b1;
  servo_holdover_seen = 1'b0;
  servo_track_seen = 1'b0;
  case (name)
    "servo_sign": servo_sign();
    "servo_gains": servo_gains();
    "servo_freerun": servo_freerun();
    "servo_lock": servo_lock();
    "servo_holdover": servo_holdover();
    "servo_holdover_long": servo_holdover_long();
    "servo_ctrl": servo_ctrl();
    "servo_dr11": servo_dr11();
    "servo_meet": servo_meet();
    "servo_spacing": servo_spacing();
    "servo_bounds": servo_bounds();
    "servo_step_result": servo_step_result();
    "servo_offset_diff": servo_offset_diff();
    "servo_offset_update": servo_offset_update();
    "servo_offset_holdover": servo_offset_holdover();
    "servo_random": servo_random();
    default: found = 1'b0;
  endcase
endtask
