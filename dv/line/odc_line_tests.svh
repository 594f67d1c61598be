// Otley-DC line tests

// Error statistics of the followers
real    cycle_peak    [NODES];
real    last_error    [NODES];
real    stats_sum_sq  [NODES];
real    stats_peak    [NODES];
int     stats_count   [NODES];
bit     stats_on;
real    peak_history  [NODES][$];
int     servo_state   [NODES];
logic   [31:0] servo_status[NODES];
logic   [31:0] trim_seen  [NODES];
logic   [31:0] last_tdiff [NODES];
bit     records_on;
bit     speed_record [NODES];

// Line layout and the servo settings of the specification's table
task automatic line_defaults(int cycle);
  string link;
  cable_ns = '{12.55, 27.35, 51.85};
  proc_ns = '{300.0, 310.0, 330.0};
  ret_ns = '{140.0, 150.0, 160.0};

  // Forward a tenth as long between two gigabit links
  proc_gbe_ns = '{30.0, 31.0, 33.0};
  ret_gbe_ns = '{14.0, 15.0, 16.0};
  if (!$value$plusargs("LINK=%s", link)) link = "100m";
  if (link != "100m" && link != "gbe") $fatal(1, "+LINK=%s: use 100m or gbe", link);
  foreach (link_gbe[n]) link_gbe[n] = link == "gbe";

  // A plain line: the ring cable is there but not connected
  ring_cable_ns = 38.45;
  ring_gbe = link == "gbe";
  ring_on = 1'b0;
  master_b_up = 1'b0;
  foreach (cable_up[i]) cable_up[i] = 1'b1;
  carry_on = 1'b0;
  status_watch = 1'b0;
  end_lag_clocks = 12;
  gap_mode = 1'b0;
  osc_nominal = '{100.0, -50.0, 35.0};
  wander_step_ppm = 0.002;
  cycle_ns = cycle;
  sync_period_ns = 125000;
  if (cycle == 125000) begin
    gain_acq_p = 7;
    gain_acq_i = 2;
    gain_track_p = 6;
    gain_track_i = 0;
    slew_track = 2000;
  end else begin
    gain_acq_p = 9;
    gain_acq_i = 4;
    gain_track_p = 8;
    gain_track_i = 2;
    slew_track = 8000;
  end
  slew_acq = 161000;
  trim_clamp = TRIM_CLAMP_MAX;
  lock_thresh = 512;
  unlock_thresh = 25600;
  lock_count = 16;
  ref_timeout = 32'h0010_0000;
  records_on = 1'b0;
  stats_on = 1'b0;
  scenario_fd = 0;
  foreach (node_fd[n]) node_fd[n] = 0;
endtask

// Open the record files and write the scenario's settings
task automatic line_open_records();
  string path;
  void'($system({"mkdir -p ", out_dir}));
  path = {out_dir, "/scenario.csv"};
  scenario_fd = $fopen(path, "w");
  chk.check(scenario_fd != 0, $sformatf("record file %s opened", path));
  $fdisplay(scenario_fd, "# test=%s", chk.test_name);
  $fdisplay(scenario_fd, "# nodes=%0d", NODES);
  $fdisplay(scenario_fd, "# cycle_ns=%0d", cycle_ns);
  $fdisplay(scenario_fd, "# sync_cycle_ns=%0d", sync_period_ns);
  $fdisplay(scenario_fd, "# acq_p=%0d", gain_acq_p);
  $fdisplay(scenario_fd, "# acq_i=%0d", gain_acq_i);
  $fdisplay(scenario_fd, "# trk_p=%0d", gain_track_p);
  $fdisplay(scenario_fd, "# trk_i=%0d", gain_track_i);
  $fdisplay(scenario_fd, "# slew_acq=%0d", slew_acq);
  $fdisplay(scenario_fd, "# slew_track=%0d", slew_track);
  $fdisplay(scenario_fd, "# clamp=%0d", trim_clamp);
  $fdisplay(scenario_fd, "# lock_thresh=%0d", lock_thresh);
  $fdisplay(scenario_fd, "# unlock_thresh=%0d", unlock_thresh);
  $fdisplay(scenario_fd, "# lock_count=%0d", lock_count);
  $fdisplay(scenario_fd, "# ref_timeout=%0d", ref_timeout);
  for (int n = 0; n < NODES; n++) $fdisplay(scenario_fd, "# ppm%0d=%.6f", n, osc_nominal[n]);
  $fdisplay(scenario_fd, "# wander_step_ppm=%.6f", wander_step_ppm);
  for (int n = 0; n < NODES; n++) $fdisplay(scenario_fd, "# link_gbe%0d=%0d", n, link_gbe[n]);
  for (int n = 0; n < NODES; n++) $fdisplay(scenario_fd, "# delay%0d=%0d", n, delay_reg[n]);
  $fdisplay(scenario_fd, "# trim0=%0d", int'(signed'(node_trim[0])));
  for (int n = 1; n < NODES; n++) $fdisplay(scenario_fd, "# state_init%0d=%0d", n, servo_state[n]);
  $fdisplay(scenario_fd, "# ppmN is in force from the first clock edge after this row's t_true_ns until the next row's");
  $fdisplay(scenario_fd, "cycle,t_true_ns,ppm0,ppm1,ppm2");
  for (int n = 1; n < NODES; n++) begin
    path = $sformatf("%s/node%0d.csv", out_dir, n);
    node_fd[n] = $fopen(path, "w");
    chk.check(node_fd[n] != 0, $sformatf("record file %s opened", path));
    $fdisplay(node_fd[n],
              "update,cycle,t_sof_ref_ns,t_sof_ns,t_apply_ns,e,trim_before,trim,state,x_ps,err_ps,gbe_ref,gbe,delay,carry_ps");
  end
  records_on = 1'b1;
endtask

// Bring the line up: reset, settings, reference time, delays, offsets, servo
// and SYNC0 on every node. A ring is measured opened and closed afterwards.
task automatic line_setup(int cycle, longint extra_offset_ns, bit ring = 1'b0);
  line_defaults(cycle);
  ring_on = ring;
  line_power_up();
  line_configure();
  line_write64(0, REG_LOAD_LO, 64'h0000_1234_5678_9ABC);
  clk_rst[0].clocks(20);
  t_first_cycle = $realtime + 1000.0;
  line_measure_delays(extra_offset_ns);
  line_write_offsets();
  if (ring) ring_close();
  for (int n = 1; n < NODES; n++) line_write(n, REG_CTRL, 32'h1);
  line_start_sync(125000, 1000);
  for (int n = 1; n < NODES; n++) begin
    line_read(n, REG_SERVO_STATUS, servo_status[n]);
    servo_state[n] = int'(servo_status[n][1:0]);
  end
  line_open_records();
  master_estimate = node_time[0].ns;
  foreach (last_tdiff[n]) begin
    last_tdiff[n] = '0;
    updates[n].delete();
    sync_pins[n].delete();
    peak_history[n].delete();
  end
endtask

// Sample the followers' errors at four even instants of the cycle
task automatic line_sample_cycle(real t_start);
  foreach (cycle_peak[n]) cycle_peak[n] = 0.0;
  for (int j = 0; j < 4; j++) begin
    line_wait_until(t_start + (real'(j) + 0.5) * real'(cycle_ns) / 4.0);
    for (int n = 1; n < NODES; n++) begin
      real error_ns;
      real magnitude;
      if (!line_error(n, error_ns)) continue;
      magnitude = (error_ns < 0.0) ? -error_ns : error_ns;
      last_error[n] = error_ns;
      if (magnitude > cycle_peak[n]) cycle_peak[n] = magnitude;
      if (stats_on) begin
        stats_sum_sq[n] += error_ns * error_ns;
        stats_count[n]++;
        if (magnitude > stats_peak[n]) stats_peak[n] = magnitude;
      end
    end
  end
  for (int n = 1; n < NODES; n++) peak_history[n].push_back(cycle_peak[n]);
endtask

// One cycle of the master: the reference write (optional), reads of each
// follower's time and difference, error samples, then a poll of each follower.
// With gaps the reads follow in a second frame after the shortest gap. Where a
// copy reaches followers before the reference, the master writes the carried
// reference time into it, and any pending RING writes follow the reads.
task automatic line_cycle(bit with_ref, bit ref_rw = 1'b0);
  line_frame    frame;
  line_frame    reads;
  line_datagram dg_ref;
  real          t_start;
  real          x_ns   [NODES];
  int           cycle;
  cycle = next_cycle;
  line_begin_cycle(cycle);
  t_start = $realtime;
  frame = new(cycle);
  if (gap_mode) reads = new(cycle);
  else reads = frame;

  // Reference read and the followers' writes in one datagram
  if (with_ref) begin
    dg_ref = frame.add(REG_SYSTIME_LO, 8, master_estimate);
    dg_ref.rd[0] = 1'b1;
    dg_ref.wr[0] = ref_rw;
    for (int n = 1; n < NODES; n++) dg_ref.wr[n] = 1'b1;
    if (carry_on) begin
      line_carry_estimate(t_start);
      for (int c = 0; c < 2; c++) frame.set_value(c, dg_ref, carry_value);
    end
  end
  for (int n = 1; n < NODES; n++) begin
    line_datagram dg;
    dg = reads.add(REG_SYSTIME_LO, 8);
    dg.rd[n] = 1'b1;
    dg = reads.add(REG_TIME_DIFF, 4);
    dg.rd[n] = 1'b1;
  end
  for (int n = 0; n < NODES; n++) begin
    line_datagram dg;
    if (!ring_write_pending[n]) continue;
    dg = frame.add(REG_RING, 4, 64'({ring_write_value[n], 1'b0}));
    dg.wr[n] = 1'b1;
    ring_write_pending[n] = 1'b0;
  end
  line_send(frame, t_start);
  if (gap_mode) line_send(reads, t_start + real'(frame.end_byte - 1 + GAP_BYTES) * BYTE_NS_GBE);

  // Sample each follower's error at the instant whose reference time it gets
  for (int n = 1; n < NODES; n++) if (!frame.after_ref[n] && !line_error(n, x_ns[n])) x_ns[n] = 0.0;
  fork
    line_sample_cycle(t_start);
    begin
      if (frame.processes[0]) begin
        line_wait_until(frame.sof_true[0]);
        for (int n = 1; n < NODES; n++) if (frame.after_ref[n] && !line_error(n, x_ns[n])) x_ns[n] = 0.0;
      end
      line_wait_frame(frame);
      line_wait_frame(reads);
      clk_rst[NODES-1].clocks(SERVO_LATENCY + 40);
      line_poll(frame, reads, with_ref, ref_rw, x_ns);
    end
  join

  // Keep the reference's reads for the carried time, from one copy only
  if (with_ref && frame.processes[0]) begin
    if (frame.copy_of[0] != ref_copy_last) begin
      ref_read_t.delete();
      ref_read_v.delete();
    end
    ref_copy_last = frame.copy_of[0];
    ref_read_t.push_back(t_start);
    ref_read_v.push_back(longint'(frame.value_at(dg_ref, 0)));
    if (ref_read_t.size() > CARRY_READS) begin
      void'(ref_read_t.pop_front());
      void'(ref_read_v.pop_front());
    end
    master_estimate = frame.value_at(dg_ref, 0) + 64'(cycle_ns);
  end else if (with_ref) begin
    master_estimate += 64'(cycle_ns);
  end
  last_frame = frame;
  next_cycle++;
endtask

// Read each follower after the frame and record its update
task automatic line_poll(line_frame frame, line_frame reads, bit with_ref, bit ref_rw, real x_ns[NODES]);
  logic [31:0] ref_tdiff;
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      begin
        line_read(node, REG_SERVO_STATUS, servo_status[node]);
        line_read(node, REG_TRIM, trim_seen[node]);
        if (node == 0) line_read(node, REG_TIME_DIFF, ref_tdiff);
      end
    join_none
  end
  wait fork;
  foreach (servo_state[n]) servo_state[n] = int'(servo_status[n][1:0]);

  // The reference steers nothing
  chk.check(updates[0].size() == 0, $sformatf("frame %0d: the reference applied no difference", frame.cycle));
  updates[0].delete();
  if (with_ref && ref_rw) begin
    chk.check_eq($sformatf("frame %0d: reference TIME_DIFF from its own read and write", frame.cycle),
                 ref_tdiff, line_expected_tdiff(0, frame));
  end

  for (int n = 1; n < NODES; n++) begin
    int          expected_count;
    logic [31:0] read_back;
    logic [31:0] tdiff_before;
    real         ref_instant;
    real         carry_ps;
    expected_count = (with_ref && frame.ref_write[n] && frame.drop_bits[n] == '0) ? 1 : 0;
    if (with_ref && frame.ref_write[n]) begin
      if (frame.drop_bits[n][DG_CIRC]) drops_circ[n]++;
      if (frame.drop_bits[n][DG_OLD_DELAY]) drops_old_delay[n]++;
      if (frame.drop_bits[n][DG_SPEED]) drops_speed[n]++;
    end
    ref_instant = frame.after_ref[n] ? frame.sof_true[0] : frame.t_sent;
    carry_ps = (carry_on && !frame.after_ref[n]) ? carry_error_ns * 1000.0 : 0.0;
    tdiff_before = last_tdiff[n];
    chk.check(updates[n].size() == expected_count,
              $sformatf("node %0d frame %0d: %0d applied differences, expected %0d (drop bits 0x%03h)", n,
                        frame.cycle, updates[n].size(), expected_count, frame.drop_bits[n]));
    while (updates[n].size() != 0) begin
      line_update_t update;
      real          err_ns;
      update = updates[n].pop_front();
      last_tdiff[n] = update.e;
      chk.check_eq($sformatf("node %0d frame %0d: time difference", n, frame.cycle), update.e,
                   line_expected_tdiff(n, frame));
      chk.check_eq($sformatf("node %0d frame %0d: TRIM after the update", n, frame.cycle),
                   trim_seen[n], update.trim);
      if (!line_error(n, err_ns)) err_ns = 0.0;
      if (records_on)
        $fdisplay(node_fd[n], "%0d,%0d,%.6f,%.6f,%.6f,%0d,%0d,%0d,%0d,%.6f,%.6f,%0d,%0d,%0d,%.6f", update_index[n],
                  frame.cycle, ref_instant, frame.sof_true[n], update.t_apply,
                  int'(signed'(update.e)), int'(signed'(update.trim_before)), int'(signed'(update.trim)),
                  servo_state[n], x_ns[n] * 1000.0, err_ns * 1000.0, GBE_EN && frame.sof_gbe[0],
                  GBE_EN && frame.sof_gbe[n], delay_reg[n], carry_ps);
      update_index[n]++;
    end

    // A read in the frame of the reference write returns the previous
    // difference, and one in the frame after it the new one
    if (!reads.processes[n]) continue;
    read_back = reads.value_at(reads.dgs[(with_ref && !gap_mode) ? 2 * n : 2 * n - 1], n)[31:0];
    chk.check(read_back === (gap_mode ? last_tdiff[n] : tdiff_before),
              $sformatf("node %0d frame %0d: TIME_DIFF read by datagram 0x%08h, expected 0x%08h", n,
                        frame.cycle, read_back, gap_mode ? last_tdiff[n] : tdiff_before));
  end
  if (status_watch) line_watch_status(frame.cycle);
endtask

// Report progress every hundred cycles
function automatic void line_progress(int count, int total);
  if (count % 100 != 0) return;
  chk.note($sformatf("cycle %0d of %0d: error %.3f / %.3f ns, state %0d / %0d, trim %0d / %0d", count,
                     total, last_error[1], last_error[2], servo_state[1], servo_state[2],
                     int'(signed'(trim_seen[1])), int'(signed'(trim_seen[2]))));
endfunction

// Run cycles until both followers track with every error under the bound
// for a number of cycles, and return the cycles taken
task automatic line_settle(int max_cycles, real bound_ns, int hold, output int taken);
  int quiet;
  quiet = 0;
  taken = -1;
  for (int c = 0; c < max_cycles; c++) begin
    line_cycle(1'b1);
    line_progress(c, max_cycles);
    if (servo_state[1] == 2 && servo_state[2] == 2 && cycle_peak[1] < bound_ns && cycle_peak[2] < bound_ns)
      quiet++;
    else quiet = 0;
    if (quiet >= hold) begin
      taken = c + 1;
      return;
    end
  end
endtask

// First cycle index from which every later cycle stays under the bound
function automatic int line_lock_cycle(int n, int from, real bound_ns);
  int lock_at;
  lock_at = -1;
  for (int c = peak_history[n].size() - 1; c >= from; c--) begin
    if (peak_history[n][c] >= bound_ns) break;
    lock_at = c - from;
  end
  return lock_at;
endfunction

// Pin time of a SYNC0 edge: the delay cell adds the code in sixteenths of the tick
function automatic real line_pin_time(line_pin_t pin);
  return pin.edge_time + real'(pin.code) * pin.tick / 16.0;
endfunction

// Largest change between consecutive SYNC0 periods at the pin within a window
function automatic void line_jitter_of(int n, real t_from, real t_to, output int periods,
                                       output real max_change_ps);
  line_pin_t pins[$];
  int        worst;
  for (int i = 0; i < sync_pins[n].size(); i++)
    if (sync_pins[n][i].edge_time >= t_from && sync_pins[n][i].edge_time <= t_to)
      pins.push_back(sync_pins[n][i]);
  periods = 0;
  max_change_ps = 0.0;
  worst = 0;
  for (int i = 2; i < pins.size(); i++) begin
    real change;
    change = ((line_pin_time(pins[i]) - line_pin_time(pins[i-1])) -
              (line_pin_time(pins[i-1]) - line_pin_time(pins[i-2]))) * 1000.0;
    if (change < 0.0) change = -change;
    if (change > max_change_ps) begin
      max_change_ps = change;
      worst = i;
    end
  end
  if (pins.size() > 1) periods = pins.size() - 1;

  // Show the three edges of the largest change
  if (worst >= 2)
    for (int i = worst - 2; i <= worst; i++)
      chk.note($sformatf("node %0d: SYNC0 edge at %.6f ns, tick %.6f ns, code %0d, %.6f ppm", n,
                         pins[i].edge_time, pins[i].tick, pins[i].code, pins[i].ppm));
endfunction

// Slew term of the specification in ps for k updates a period
function automatic real line_slew_term_ps(int slew, int updates_per_period);
  return real'(updates_per_period) * real'(slew) / 4294967296.0 * (real'(sync_period_ns) / TICK_NS) *
      1000.0;
endfunction

// Period bound of the specification in fine steps for a slew term
function automatic int line_spec_steps(real term_ps);
  real units;
  int  whole;
  units = term_ps / 1000.0 * 256.0;
  whole = int'($floor(units / 30.0));
  return whole + ((units - 30.0 * real'(whole) <= 13.0) ? 1 : 2);
endfunction

// Check the SYNC0 jitter of both followers against the specification's bound
// and against the requirement (slew term plus one fine step)
function automatic void line_check_jitter(real t_from, real t_to, int updates_per_period, int min_periods);
  real term_ps;
  real spec_ps;
  real target_ps;
  term_ps = line_slew_term_ps(slew_track, updates_per_period);
  spec_ps = real'(line_spec_steps(term_ps)) * 117.1875;
  target_ps = term_ps + 117.1875;
  for (int n = 1; n < NODES; n++) begin
    int  periods;
    real change_ps;
    line_jitter_of(n, t_from, t_to, periods, change_ps);
    chk.note($sformatf("node %0d: %0d SYNC0 periods of %0d ns, largest change %.3f ps (slew term %.3f ps, specification bound %.3f ps, target %.3f ps)",
                       n, periods, sync_period_ns, change_ps, term_ps, spec_ps, target_ps));
    chk.check(periods >= min_periods, $sformatf("node %0d: %0d SYNC0 periods measured, at least %0d", n,
                                                periods, min_periods));
    // Allow 1 ps for the node's own oscillator, whose wander moves the fine
    // grid in true time by up to 0.5 ps between two periods
    chk.check(change_ps <= spec_ps + 1.0,
              $sformatf("node %0d: SYNC0 period change %.3f ps within the specification's %.3f ps", n,
                        change_ps, spec_ps));
    if (updates_per_period == 1)
      chk.check(change_ps <= target_ps, $sformatf("node %0d: SYNC0 period change %.3f ps within the target %.3f ps",
                                                  n, change_ps, target_ps));
  end
endfunction

// Check the SYNC0 period change of both followers without fine codes, which
// the specification bounds below the slew term plus two clocks
function automatic void line_check_clock_jitter(real t_from, real t_to, int updates_per_period,
                                                int min_periods);
  real term_ps;
  real bound_ps;
  term_ps  = line_slew_term_ps(slew_track, updates_per_period);
  bound_ps = term_ps + 2.0 * TICK_NS * 1000.0;
  for (int n = 1; n < NODES; n++) begin
    int  periods;
    real change_ps;
    line_jitter_of(n, t_from, t_to, periods, change_ps);
    chk.note($sformatf("node %0d: %0d SYNC0 periods of %0d ns, largest change %.3f ps (slew term %.3f ps, specification bound below %.3f ps)",
                       n, periods, sync_period_ns, change_ps, term_ps, bound_ps));
    chk.check(periods >= min_periods, $sformatf("node %0d: %0d SYNC0 periods measured, at least %0d", n,
                                                periods, min_periods));
    // Allow 1 ps for two clocks of an oscillator up to 100 ppm off nominal
    chk.check(change_ps < bound_ps + 1.0,
              $sformatf("node %0d: SYNC0 period change %.3f ps below the specification's %.3f ps", n,
                        change_ps, bound_ps));
  end
endfunction

// Close the records and run the loop model on them
task automatic line_run_model();
  int status;
  if (scenario_fd != 0) $fclose(scenario_fd);
  for (int n = 1; n < NODES; n++) if (node_fd[n] != 0) $fclose(node_fd[n]);
  scenario_fd = 0;
  records_on = 1'b0;
  chk.note($sformatf("loop model on %s", out_dir));
  status = $system({"python3 dv/line/loop_model.py ", out_dir});
  chk.check(status == 0, $sformatf("loop model exit status %0d", status));
endtask

// Close the invariant checks and print the closing line
task automatic line_close();
  int unsigned passed;
  int unsigned failed;
  passed = 0;
  failed = 0;
  g_node[0].u_checks.close(passed, failed);
  g_node[1].u_checks.close(passed, failed);
  g_node[2].u_checks.close(passed, failed);
  chk.passed += passed;
  chk.failed += failed;
  for (int n = 0; n < NODES; n++)
    if (apb[n].timeouts != 0) chk.check(1'b0, $sformatf("node %0d: %0d APB accesses timed out", n, apb[n].timeouts));
  chk.close();
endtask

// Speed check: bring the line up and run a few cycles
task automatic line_smoke();
  int cycles;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20;
  line_setup(31250, 0);
  for (int c = 0; c < cycles; c++) begin
    line_cycle(1'b1);
    chk.note($sformatf("cycle %0d: error %.3f / %.3f ns, state %0d / %0d, trim %0d / %0d", c, last_error[1],
                       last_error[2], servo_state[1], servo_state[2], int'(signed'(trim_seen[1])),
                       int'(signed'(trim_seen[2]))));
  end
  line_run_model();
endtask

// Accuracy: after lock, 2,000 cycles of 31.25 us under 0.5 ns RMS and 1.5 ns
// peak; SYNC0 at 125 us meets the bound for four updates a period. With
// +PTP_NODE a PTP stack steers that follower's PTP time meanwhile.
task automatic line_accuracy();
  int  taken;
  real t_from;
  line_setup(31250, 0);
  ptp_go = 1'b1;
  line_settle(1000, 2.0, 50, taken);
  chk.check(taken > 0, $sformatf("both followers tracking under 2 ns after %0d cycles", taken));
  chk.note($sformatf("settled after %0d cycles; measuring 2000 cycles", taken));
  foreach (stats_sum_sq[n]) begin
    stats_sum_sq[n] = 0.0;
    stats_peak[n] = 0.0;
    stats_count[n] = 0;
  end
  stats_on = 1'b1;
  t_from = $realtime;
  for (int c = 0; c < 2000; c++) begin
    line_cycle(1'b1);
    line_progress(c, 2000);
  end
  stats_on = 1'b0;
  for (int n = 1; n < NODES; n++) begin
    real rms;
    rms = (stats_count[n] > 0) ? $sqrt(stats_sum_sq[n] / real'(stats_count[n])) : 1.0e9;
    chk.note($sformatf("node %0d: error %.4f ns RMS, %.4f ns peak over %0d samples", n, rms, stats_peak[n],
                       stats_count[n]));
    chk.check(stats_count[n] >= 8000, $sformatf("node %0d: %0d error samples", n, stats_count[n]));
    chk.check(rms < 0.5, $sformatf("node %0d: error %.4f ns RMS under 0.5 ns", n, rms));
    chk.check(stats_peak[n] < 1.5, $sformatf("node %0d: error peak %.4f ns under 1.5 ns", n, stats_peak[n]));
  end
  if (FINE_EN) line_check_jitter(t_from, $realtime, 4, 490);
  else line_check_clock_jitter(t_from, $realtime, 4, 490);
  line_check_frame_timing(1'b0);
  ptp_finish();
  line_run_model();
endtask

// Lock time: from 1 us of error after the offset write, under 2 ns within 400 cycles
task automatic line_lock();
  int from;
  line_setup(31250, 1000);
  from = peak_history[1].size();
  for (int c = 0; c < 600; c++) begin
    line_cycle(1'b1);
    if (c == 0)
      for (int n = 1; n < NODES; n++) begin
        chk.note($sformatf("node %0d: initial error %.3f ns", n, last_error[n]));
        chk.check(last_error[n] > 900.0 && last_error[n] < 1100.0,
                  $sformatf("node %0d: initial error %.3f ns near 1 us", n, last_error[n]));
      end
    line_progress(c, 600);
  end
  for (int n = 1; n < NODES; n++) begin
    int lock_at;
    lock_at = line_lock_cycle(n, from, 2.0);
    chk.note($sformatf("node %0d: error under 2 ns from cycle %0d on", n, lock_at));
    chk.check(lock_at >= 0 && lock_at <= 400, $sformatf("node %0d: locked in %0d cycles, at most 400", n, lock_at));
  end
  line_check_frame_timing(1'b0);
  line_run_model();
endtask

// SYNC0 jitter at 125 us with one servo update a period, 2,000 periods after lock
task automatic line_jitter();
  int  taken;
  real t_from;
  line_setup(125000, 0);
  line_settle(1000, 2.0, 20, taken);
  chk.check(taken > 0, $sformatf("both followers tracking under 2 ns after %0d cycles", taken));
  t_from = $realtime;
  for (int c = 0; c < 2002; c++) begin
    line_cycle(1'b1);
    line_progress(c, 2002);
  end
  line_check_jitter(t_from, $realtime, 1, 2000);
  line_run_model();
endtask

// Reference lost for 1,000 cycles, returning with a step of 1 us
task automatic line_holdover();
  int          taken;
  logic [31:0] frozen [NODES];
  int          entered[NODES];
  int          from;
  int          relock [NODES];
  logic [31:0] irq_status;
  line_setup(31250, 0);
  line_settle(1000, 2.0, 50, taken);
  chk.check(taken > 0, $sformatf("both followers tracking under 2 ns after %0d cycles", taken));
  for (int n = 1; n < NODES; n++) begin
    line_write(n, REG_SERVO_STATUS, 32'h70);
    entered[n] = -1;
  end

  chk.note("reference lost for 1000 cycles");
  for (int c = 0; c < 1000; c++) begin
    line_cycle(1'b0);
    for (int n = 1; n < NODES; n++) begin
      if (entered[n] < 0 && servo_state[n] == 3) begin
        entered[n] = c;
        frozen[n] = trim_seen[n];
        chk.note($sformatf("node %0d: holdover from cycle %0d, trim %0d, status 0x%02h", n, c,
                           int'(signed'(frozen[n])), servo_status[n]));
        chk.check(servo_status[n][6] === 1'b1, $sformatf("node %0d: REF_LOST set in holdover", n));
        line_read(n, REG_IRQ_STATUS, irq_status);
        chk.check(irq_status[IRQ_REF_LOST] === 1'b1, $sformatf("node %0d: IRQ_REF_LOST raised", n));
      end else if (entered[n] >= 0) begin
        chk.check(servo_state[n] == 3, $sformatf("node %0d cycle %0d: still in holdover", n, c));
        chk.check_eq($sformatf("node %0d cycle %0d: trim frozen in holdover", n, c), trim_seen[n], frozen[n]);
      end
    end
    if (c == 500) begin
      chk.note("reference steps by 1 us");
      line_write64(0, REG_STEP_LO, 64'd1000);
    end
    line_progress(c, 1000);
  end
  for (int n = 1; n < NODES; n++) begin
    real timeout_cycles = real'(ref_timeout) * TICK_NS / real'(cycle_ns);
    chk.check(entered[n] >= 0 && real'(entered[n]) <= timeout_cycles + 2.0,
              $sformatf("node %0d: holdover entered at cycle %0d, timeout %.1f cycles", n, entered[n],
                        timeout_cycles));
    chk.note($sformatf("node %0d: error %.3f ns at the end of holdover", n, last_error[n]));
  end

  chk.note("reference returns");
  from = peak_history[1].size();
  for (int c = 0; c < 600; c++) begin
    line_cycle(1'b1);
    if (c == 0)
      for (int n = 1; n < NODES; n++)
        chk.check(servo_state[n] == 1, $sformatf("node %0d: acquiring after the reference returns (state %0d)",
                                                 n, servo_state[n]));
    line_progress(c, 600);
  end
  for (int n = 1; n < NODES; n++) begin
    relock[n] = line_lock_cycle(n, from, 2.0);
    chk.note($sformatf("node %0d: relocked under 2 ns after %0d cycles, state %0d", n, relock[n], servo_state[n]));
    chk.check(relock[n] >= 0 && relock[n] <= 400, $sformatf("node %0d: relocked in %0d cycles, at most 400", n,
                                                            relock[n]));
    chk.check(servo_state[n] == 2, $sformatf("node %0d: tracking again (state %0d)", n, servo_state[n]));
  end
  line_run_model();
endtask

// The reference reads and writes system time in one datagram
task automatic line_ref_rw();
  int taken;
  line_setup(31250, 0);
  chk.note("reference reads and writes system time in one datagram");
  for (int c = 0; c < 400; c++) begin
    line_cycle(1'b1, 1'b1);
    chk.check(servo_state[0] == 0, $sformatf("cycle %0d: reference stays in free-run", c));
    chk.check_eq($sformatf("cycle %0d: reference trim", c), trim_seen[0], 32'h0);
    line_progress(c, 400);
  end
  for (int n = 1; n < NODES; n++)
    chk.check(servo_state[n] == 2 && cycle_peak[n] < 2.0,
              $sformatf("node %0d: tracking under 2 ns (state %0d, %.3f ns)", n, servo_state[n], cycle_peak[n]));
  line_run_model();
endtask

// Gigabit frame ends: the lag after the last check-sequence byte and the
// clocks left to the next port-0 start of frame, which must keep the spacing
function automatic void line_check_frame_timing(bit shortest_gap);
  for (int n = 0; n < NODES; n++) begin
    if (!link_gbe[n]) continue;
    chk.note($sformatf("node %0d: frame end at most %.2f clocks after the last check-sequence byte, next start of frame at least %0d clocks after a frame end",
                       n, end_lag_max[n], end_to_sof_min[n]));
    chk.check(end_lag_max[n] <= real'(end_lag_clocks),
              $sformatf("node %0d: frame-end lag %.2f clocks, at most %0d", n, end_lag_max[n], end_lag_clocks));
    chk.check(end_to_sof_min[n] >= 42,
              $sformatf("node %0d: %0d clocks from a frame end to the next start of frame, at least 42", n,
                        end_to_sof_min[n]));
    if (shortest_gap) begin
      chk.check(end_lag_max[n] > real'(end_lag_clocks - 1),
                $sformatf("node %0d: frame-end lag %.2f clocks reaches %0d", n, end_lag_max[n], end_lag_clocks));
      chk.check(end_to_sof_min[n] <= 50,
                $sformatf("node %0d: %0d clocks from a frame end to the next start of frame, the shortest gap gives 48 to 50",
                          n, end_to_sof_min[n]));
    end
  end
endfunction

// Read DG_STATUS on every node and compare it with the bits expected
task automatic line_check_dg_status(string when, logic [31:0] expected[NODES]);
  logic [31:0] status[NODES];
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      line_read(node, REG_DG_STATUS, status[node]);
    join_none
  end
  wait fork;
  for (int n = 0; n < NODES; n++)
    chk.check(status[n] === expected[n],
              $sformatf("node %0d %s: DG_STATUS 0x%03h, expected 0x%03h (SPACING is bit 1, SPEED bit 8)", n,
                        when, status[n], expected[n]));
endtask

// Gigabit frames in pairs with an 8-byte gap and the latest frame end: no
// spacing error and every difference applied
task automatic line_gap();
  int          taken;
  logic [31:0] none[NODES];
  foreach (none[n]) none[n] = '0;
  line_setup(31250, 0);
  if (!line_all_gbe()) $fatal(1, "line_gap runs with every link at 1 Gb/s (+LINK=gbe)");
  gap_mode = 1'b1;
  end_lag_clocks = 24;
  chk.note("reads follow each reference frame after an 8-byte gap; frame end 24 clocks after the last check-sequence byte");
  for (int c = 0; c < 600; c++) begin
    line_cycle(1'b1);
    line_progress(c, 600);
    if (c % 100 == 99) line_check_dg_status($sformatf("after cycle %0d", c), none);
  end
  for (int n = 1; n < NODES; n++)
    chk.check(servo_state[n] == 2 && cycle_peak[n] < 2.0,
              $sformatf("node %0d: tracking under 2 ns (state %0d, %.3f ns)", n, servo_state[n], cycle_peak[n]));
  line_check_frame_timing(1'b1);
  line_run_model();
endtask

// RX_STATUS speed bits and IRQ_SPEED on every node against the model
task automatic line_check_speed_bits(string when);
  logic [31:0] rx_status [NODES];
  logic [31:0] irq_status[NODES];
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      begin
        line_read(node, REG_RX_STATUS, rx_status[node]);
        line_read(node, REG_IRQ_STATUS, irq_status[node]);
      end
    join_none
  end
  wait fork;
  for (int n = 0; n < NODES; n++) begin
    chk.check_eq($sformatf("node %0d %s: RX_STATUS SPEED_CHANGED", n, when), rx_status[n][27:24],
                 speed_changed[n]);
    chk.check_eq($sformatf("node %0d %s: IRQ_STATUS IRQ_SPEED", n, when), irq_status[n][IRQ_SPEED],
                 |speed_changed[n]);
    chk.check_eq($sformatf("node %0d %s: o_irq with only IRQ_SPEED enabled", n, when), vif[n].irq,
                 |speed_changed[n]);
  end
endtask

// Lock at 1 Gb/s, then the link to the last follower drops to 100 Mb/s: its
// differences are dropped until the master measures again and writes DELAY
task automatic line_speed();
  int          taken;
  int          from;
  int          last;
  int          relock[NODES];
  int          track_at[NODES];
  logic [31:0] loop_seen[NODES];
  longint      local_ts[NODES];
  real         t_sent;
  logic [31:0] expected[NODES];
  last = NODES - 1;
  line_setup(31250, 0);
  if (!line_all_gbe()) $fatal(1, "line_speed starts with every link at 1 Gb/s (+LINK=gbe)");
  line_settle(1000, 2.0, 50, taken);
  chk.check(taken > 0, $sformatf("both followers tracking under 2 ns after %0d cycles", taken));
  for (int n = 0; n < NODES; n++) line_write(n, REG_IRQ_ENABLE, 32'(1) << IRQ_SPEED);
  clk_rst[0].clocks(10);
  line_check_speed_bits("at 1 Gb/s");

  // Drop the link and check the flags of the first frame
  chk.note($sformatf("link %0d drops to 100 Mb/s", last));
  link_gbe[last] = 1'b0;
  foreach (expected[n]) expected[n] = '0;
  expected[last][8] = 1'b1;
  for (int c = 0; c < 4; c++) begin
    line_cycle(1'b1);
    chk.note($sformatf("cycle %0d at 100 Mb/s: error %.3f / %.3f ns, state %0d / %0d", c, last_error[1],
                       last_error[2], servo_state[1], servo_state[2]));
    if (c == 0) begin
      chk.check(speed_changed[last][0] && speed_changed[last-1][1],
                "the model flags the speed change on both ends of the link");
      line_check_speed_bits("after the speed change");
      for (int n = 0; n < NODES; n++) begin
        if (speed_changed[n] == 4'h0) continue;
        line_write(n, REG_RX_STATUS, 32'(speed_changed[n]) << 24);
        line_write(n, REG_IRQ_STATUS, 32'(1) << IRQ_SPEED);
        speed_changed[n] = 4'h0;
      end
      clk_rst[0].clocks(10);
      line_check_speed_bits("after clearing");
    end
    line_check_dg_status($sformatf("in cycle %0d with DELAY stale", c), expected);
    line_write(last, REG_DG_STATUS, 32'h1FF);
  end

  // Measure once with the old tags, which leaves LOOP1 unchanged where the speeds changed
  chk.note("master measures with the forwarding tags of 1 Gb/s");
  line_measure_frame(0, loop_seen, local_ts, t_sent);
  chk.check(tag_mismatch[last-1][1], $sformatf("node %0d: TAG_MISMATCH of port 1 expected", last - 1));
  for (int n = 0; n < NODES; n++) begin
    if (tag_mismatch[n] == 4'h0) continue;
    line_write(n, REG_RX_STATUS, 32'(tag_mismatch[n]) << 20);
    tag_mismatch[n] = 4'h0;
  end

  // Measure with the constants of the new speeds and write DELAY alone
  chk.note("master writes the forwarding constants of the new speeds and measures again");
  for (int n = 0; n < NODES; n++) line_write_forwarding(n);
  line_measure_delays(0);
  line_write_delays(1'b0);
  expected[last] = '0;

  chk.note("differences applied again");
  from = peak_history[1].size();
  foreach (track_at[n]) track_at[n] = -1;
  for (int c = 0; c < 600; c++) begin
    line_cycle(1'b1);
    for (int n = 1; n < NODES; n++) if (track_at[n] < 0 && servo_state[n] == 2) track_at[n] = c;
    line_progress(c, 600);
  end
  line_check_dg_status("after the new DELAY", expected);
  for (int n = 1; n < NODES; n++) begin
    relock[n] = line_lock_cycle(n, from, 2.0);
    chk.note($sformatf("node %0d: under 2 ns from cycle %0d after the new DELAY, tracking from cycle %0d, state %0d",
                       n, relock[n], track_at[n], servo_state[n]));
    chk.check(relock[n] >= 0 && relock[n] <= 400, $sformatf("node %0d: relocked in %0d cycles, at most 400", n,
                                                            relock[n]));
    chk.check(servo_state[n] == 2, $sformatf("node %0d: tracking again (state %0d)", n, servo_state[n]));
  end
  line_check_frame_timing(1'b0);
  line_run_model();
endtask
