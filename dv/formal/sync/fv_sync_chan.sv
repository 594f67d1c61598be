// SYNC channel proof harness

module fv_sync_chan
  import odc_pkg::*;
#(
    parameter bit FINE_EN    = 1'b0,
    parameter int GUARD_NS   = SYNC_GUARD_NS,
    parameter int WAIT_LIMIT = SEQ_BUDGET - 5,
    parameter bit CYCLE_COVER = 1'b0,
    parameter bit SYNC1_USE   = 1'b0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_step,
    input logic        [  NS_W-1:0] i_step_ns,
    input logic        [FRAC_W-1:0] i_step_frac,
    input logic signed [      22:0] i_trim,
    input logic                     i_load,
    input logic        [  NS_W-1:0] i_load_target,
    input logic                     i_load_step,
    input logic                     i_activate,
    input logic                     i_stop,
    input logic                     i_stop_keep,
    input logic                     i_ack,
    input logic        [       1:0] i_mode,
    input logic                     i_update,
    input logic        [      31:0] i_cycle,
    input logic        [      17:0] i_width,
    input logic                     i_gnt,
    input logic        [  NS_W-1:0] i_init_ns,
    input logic        [FRAC_W-1:0] i_init_frac
);

  // The proofs run at full size, with the guard of the package and grants up
  // to the sequencer budget. Only the cover tasks shorten both, so that a
  // whole cycle fits in their depth.

  // With SYNC1_USE the channel is driven as SYNC1 is: each load is a base that
  // the job advances by the shift, and the next base can load while the
  // channel runs, once its target has fired. Any base load may keep the step
  // check, as one that a step held back for a clock does.

  // An activation can come in any clock, so also in the clock of any result.
  // It meets the channel stopped, or stops it and may load it again in the
  // same clock, as the generator does with a single-shot SYNC1 that runs on
  // after SYNC0 has stopped. A pulse of the earlier activation can then be
  // high, falling or rising, in any mode.

  // Times in units of 2^-32 ns
  localparam int FULL_W = NS_W + FRAC_W;
  localparam logic [FULL_W-1:0] UNIT = FULL_W'(1) << (FRAC_W - TS_FRAC_W);
  localparam logic [FULL_W-1:0] STEP = FULL_W'(FINE_STEP_TS) * UNIT;
  localparam logic [FULL_W-1:0] HIT_AHEAD = FULL_W'(2 * TICK_TS) * UNIT;
  localparam logic [FULL_W-1:0] TICK_MAX =
      (FULL_W'(1) << FRAC_W) + FULL_W'(NOMINAL_FRAC) + FULL_W'(TRIM_CLAMP_MAX);
  localparam logic [FULL_W-1:0] NS = FULL_W'(1) << FRAC_W;
  localparam logic [FULL_W-1:0] WINDOW = FULL_W'(1) << (SYNC_WINDOW_NS_W - 1 + FRAC_W);

  // An armed target is never passed: it hits in the first clock that it is due
  localparam logic signed [FULL_W-1:0] ARMED_MIN = FINE_EN ? HIT_AHEAD - TICK_MAX : -TICK_MAX;

  // Lead of a checked target that is not armed yet: the guard less the
  // longest job at 2 ns a clock, well above one hit distance
  localparam logic signed [FULL_W-1:0] LEAD_MIN = FULL_W'(GUARD_NS - 2 * (WAIT_LIMIT + 5) - 1) * NS;

  // Compare and position offsets of the channel
  localparam int WIN_FRAC_W = 32 - SYNC_WINDOW_NS_W;
  localparam logic [31:0] CMP_OFS = FINE_EN ? 32'(2 * TICK_TS) << (WIN_FRAC_W - TS_FRAC_W) : 32'd1;
  localparam logic [8:0] POS_OFS = 9'(15 * FINE_STEP_TS);

  localparam int WIN_NS = 1 << (SYNC_WINDOW_NS_W - 1);
  localparam logic [TS_W-1:0] GUARD_TS = TS_W'(GUARD_NS) << TS_FRAC_W;
  localparam logic [TS_W-1:0] WIN_TS = TS_W'(WIN_NS) << TS_FRAC_W;
  localparam int RECHECK_NS = 1 << SYNC_RECHECK_BIT;
  localparam int WAIT_AHEAD_NS = RECHECK_NS - 4 * SEQ_BUDGET;
  localparam int JOB_AGE_NS = 2 * (SEQ_BUDGET + 1);
  localparam int MIN_WIDTH_NS = 8;

  localparam logic [2:0] TGT_NONE = 3'd0;
  localparam logic [2:0] TGT_JOB = 3'd1;
  localparam logic [2:0] TGT_WAIT = 3'd2;
  localparam logic [2:0] TGT_READY = 3'd3;
  localparam logic [2:0] TGT_ARMED = 3'd4;
  localparam logic KIND_CHECK = 1'b0;
  localparam logic KIND_ADVANCE = 1'b1;
  localparam logic [1:0] MODE_CYCLIC = 2'd0;
  localparam logic [1:0] MODE_SINGLE = 2'd1;
  localparam logic [1:0] MODE_ACK = 2'd2;

  logic                     init_r = 1'b1;
  systime_t                 time_r;
  logic                     step_r;
  logic        [       1:0] mode_r;
  logic        [      31:0] cycle_r;
  logic        [      17:0] width_r;
  logic        [      17:0] pulse_width_r;

  logic                     req;
  seq_opnd_t                opnd;
  seq_res_t                 res;
  logic                     gnt;
  logic                     sync;
  logic        [       3:0] fine;
  logic                     running;
  logic                     free;
  logic                     idle;
  logic                     edge_hit;
  logic                     rise;
  logic                     overrun;
  logic                     late;
  logic                     new_target;
  logic        [  NS_W-1:0] target;

  // Sequencer stand-in
  logic                     job_busy_r;
  logic        [       1:0] job_age_r;
  logic        [       5:0] job_wait_r;
  logic        [       5:0] elapsed_r;
  seq_opnd_t                job_opnd_r;
  ts_t                      job_t;
  ts_t                      job_e;
  ts_t                      job_r;

  // Cycle model and monitors
  logic        [  NS_W-1:0] model_r;
  logic        [  NS_W-1:0] fall_model_r;
  logic                     fired_r;
  logic                     check_wait_r;
  logic                     raised_fresh_r;
  logic                     granted_fresh_r;
  logic                     one_shot;
  logic                     pending;
  logic                     due;
  logic                     kill;
  logic                     update;
  logic                     update1;
  logic        [      31:0] cycle_nxt;
  logic                     hit_pend_r;
  logic        [       1:0] hit_age_r;
  logic        [FULL_W-1:0] hit_time_r;
  logic        [  NS_W-1:0] hit_target_r;
  logic        [FULL_W-1:0] time_prev_r;
  logic                     sync_prev_r;
  logic                     step_prev_r;
  logic                     rise_seen;
  logic        [       1:0] rises_since_arm_r;
  logic        [  NS_W-1:0] armed_target_r;

  // Distances
  logic        [FULL_W-1:0] now_full;
  logic signed [FULL_W-1:0] lead;
  logic signed [FULL_W-1:0] fall_lead;
  logic signed [FULL_W-1:0] edge_error;
  logic signed [FULL_W-1:0] pin_error;
  ts_t                      now_ts;
  ts_t                      since_d;
  ts_t                      check_lead;
  logic        [  NS_W-1:0] ahead;
  logic signed [  NS_W+1:0] ahead_folded;
  logic        [  NS_W-1:0] fall_target;
  logic                     job_open;
  logic        [  TS_W-1:0] hit_distance;
  logic        [  NS_W-1:0] time_since_target;

  odc_sync_chan #(
      .JOB    (JOB_SYNC0),
      .FINE_EN(FINE_EN),
      .WIDTH_W(18)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (time_r),
      .i_step           (step_r),
      .i_load           (i_load),
      .i_load_target    (i_load_target),
      .i_load_adv       (SYNC1_USE),
      .i_load_step      (SYNC1_USE && i_load_step && !i_activate),
      .i_stop           (i_stop),
      .i_stop_keep_check(i_stop_keep),
      .i_discard        (i_activate),
      .i_auto_adv       (!SYNC1_USE && (mode_r != MODE_SINGLE)),
      .i_single         (mode_r == MODE_SINGLE),
      .i_ack_mode       (mode_r == MODE_ACK),
      .i_ack            (i_ack),
      .i_incr           (cycle_r),
      .i_width          (width_r),
      .o_req            (req),
      .i_gnt            (gnt),
      .o_opnd           (opnd),
      .i_res            (res),
      .o_sync           (sync),
      .o_fine           (fine),
      .o_running        (running),
      .o_free           (free),
      .o_idle           (idle),
      .o_edge           (edge_hit),
      .o_rise           (rise),
      .o_overrun        (overrun),
      .o_late           (late),
      .o_new_target     (new_target),
      .o_target         (target)
  );

  // Time base: any start, trimmed ticks within the clamp, and steps to any value
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (init_r) begin
      time_r.ns   <= i_init_ns;
      time_r.frac <= i_init_frac;
      step_r      <= 1'b0;
    end else if (i_step) begin
      time_r.ns   <= i_step_ns;
      time_r.frac <= i_step_frac;
      step_r      <= 1'b1;
    end else begin
      {time_r.ns, time_r.frac} <= {time_r.ns, time_r.frac} +
                                  {NS_W'(1), NOMINAL_FRAC + FRAC_W'(i_trim)};
      step_r <= 1'b0;
    end
  end

  // Configuration: the mode changes at a load, cycle and width at a load or
  // at the rise compare hit, as an update applies them. Driven as SYNC1, shift
  // and width also change in any clock once the target of the last load has
  // passed its first check, as an update at a SYNC0 target does, and the
  // pulse keeps the width of its load.
  assign update    = edge_hit & i_update & ~SYNC1_USE;
  assign update1   = SYNC1_USE & i_update & ~i_load & (u_dut.kind_r == KIND_CHECK) & ~u_dut.fresh_r;
  assign cycle_nxt = (i_load || update) ? i_cycle : cycle_r;

  always_ff @(posedge i_clk) begin
    if (init_r || i_load) begin
      mode_r <= i_mode;
    end
    if (init_r || i_load || update || update1) begin
      cycle_r <= i_cycle;
      width_r <= i_width;
    end
    if (init_r || i_load || update) begin
      pulse_width_r <= i_width;
    end
  end

  // Grant at any clock, at the latest after the wait limit; results follow the grant
  assign gnt   = req & ~job_busy_r & (i_gnt | (job_wait_r >= 6'(WAIT_LIMIT)));
  assign job_t = job_opnd_r.mode[0] ? job_opnd_r.a : job_opnd_r.a + job_opnd_r.b;
  assign job_e = job_t + job_opnd_r.c;
  assign job_r = job_t - job_opnd_r.d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_busy_r <= 1'b0;
      job_age_r  <= '0;
      job_wait_r <= '0;
    end else begin
      if (gnt) begin
        job_busy_r <= 1'b1;
        job_age_r  <= '0;
        job_opnd_r <= opnd;
      end else if (job_busy_r) begin
        job_age_r <= job_age_r + 2'd1;
        if (job_age_r == 2'd2) job_busy_r <= 1'b0;
      end
      if (!req || gnt) begin
        job_wait_r <= '0;
      end else if (job_wait_r != '1) begin
        job_wait_r <= job_wait_r + 6'd1;
      end
    end
  end

  always_comb begin
    res = '0;
    if (job_busy_r) begin
      res.valid = 1'b1;
      res.job   = JOB_SYNC0;
      res.sel   = job_age_r;
      res.last  = (job_age_r == 2'd2);
      case (job_age_r)
        2'd0:    res.value = job_t;
        2'd1:    res.value = job_e;
        default: res.value = job_r;
      endcase
      res.flag[0] = $signed(job_r) < $signed(GUARD_TS);
      res.flag[1] = !res.flag[0] && ($signed(job_r) < $signed(WIN_TS));
    end
  end

  // Count the clocks since the channel took the time of its request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r <= '0;
    end else if (u_dut.need_r && !u_dut.req_r && !u_dut.busy_r && !step_r) begin
      elapsed_r <= 6'd1;
    end else if ((u_dut.req_r || u_dut.busy_r) && (elapsed_r != '1)) begin
      elapsed_r <= elapsed_r + 6'd1;
    end
  end

  // Inputs as the parent drives them, with the configuration checks of an
  // activation and an update
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (i_mode != 2'd3);
    assume ((i_trim >= -23'(TRIM_CLAMP_MAX)) && (i_trim <= 23'(TRIM_CLAMP_MAX)));
    if (i_load && !i_activate) assume (!i_stop && !i_stop_keep);
    if (i_activate) assume (!i_stop_keep);
    if (i_activate && running) assume (i_stop);
    if (i_load && (!running || !SYNC1_USE)) assume (i_activate);
    if (i_load && running && !i_activate) begin
      assume (free && !step_r && (mode_r != MODE_SINGLE) && (i_mode == mode_r));

      // The refused configurations keep the next SYNC1 target a guard
      // interval past the fall of the pulse in progress
      if (u_dut.fall_armed_r) begin
        assume ($signed(i_load_target + NS_W'(i_cycle) - fall_model_r) >= $signed(NS_W'(GUARD_NS)));
      end
    end
    if (init_r || i_load) begin
      if (i_mode != MODE_ACK) assume (i_width >= 18'(MIN_WIDTH_NS));
      if (!SYNC1_USE && (i_mode == MODE_CYCLIC)) begin
        assume (33'(i_cycle) >= 33'(i_width) + 33'(GUARD_NS));
      end
      if (!SYNC1_USE && (i_mode == MODE_ACK)) assume (33'(i_cycle) >= 33'(MIN_WIDTH_NS + GUARD_NS));
    end
    if (update) begin
      if (mode_r != MODE_ACK) assume (i_width >= 18'(MIN_WIDTH_NS));
      if (mode_r == MODE_CYCLIC) assume (33'(i_cycle) >= 33'(i_width) + 33'(GUARD_NS));
      if (mode_r == MODE_ACK) assume (33'(i_cycle) >= 33'(MIN_WIDTH_NS + GUARD_NS));
    end
    if (update && (mode_r == MODE_CYCLIC)) assume (33'(i_cycle) >= 33'(width_r) + 33'(GUARD_NS));
    if (update1 && (mode_r != MODE_ACK)) assume (i_width >= 18'(MIN_WIDTH_NS));
  end

  // Cycle model: the load sets the first target and every rise hit of a
  // cyclic or acknowledged output adds the cycle in force after it
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      model_r <= i_load_target + (SYNC1_USE ? NS_W'(i_cycle) : '0);
      fired_r <= 1'b0;
    end else if (edge_hit) begin
      fired_r <= 1'b1;
      if (!SYNC1_USE && (mode_r != MODE_SINGLE)) model_r <= model_r + NS_W'(cycle_nxt);
    end
    if (edge_hit && !u_dut.high_r && (mode_r != MODE_ACK)) begin
      fall_model_r <= u_dut.target_r + NS_W'(pulse_width_r);
    end
  end

  // A target waits for its check after a load or a step, until the last
  // result of a job granted after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_wait_r    <= 1'b0;
      raised_fresh_r  <= 1'b0;
      granted_fresh_r <= 1'b0;
    end else begin
      if (u_dut.need_r && !u_dut.req_r && !u_dut.busy_r && !step_r) begin
        raised_fresh_r <= check_wait_r && running && !i_stop && !i_stop_keep && !i_load;
      end
      if (gnt) begin
        raised_fresh_r  <= 1'b0;
        granted_fresh_r <= raised_fresh_r && !step_r && !i_stop && !i_stop_keep && !i_load;
      end
      if (res.valid && res.last) begin
        granted_fresh_r <= 1'b0;
        if (granted_fresh_r && !step_r) check_wait_r <= 1'b0;
      end
      if (step_r || i_load) check_wait_r <= 1'b1;
      if (step_r || i_load || i_stop || i_stop_keep || i_activate) begin
        raised_fresh_r  <= 1'b0;
        granted_fresh_r <= 1'b0;
      end
    end
  end

  // Follow the jobs by handshake alone: a job is requested from its request
  // to its last result, and an activation that finds one requested makes it old
  logic            old_job_r;
  logic            old_open_r;
  logic            old_result;
  logic            old_result_r;
  logic            req_prev_r;
  logic            load_r;
  logic [NS_W-1:0] target_prev_r;
  logic [    31:0] fall_win_prev_r;
  logic [     8:0] fall_pos_prev_r;

  assign old_result = res.valid & (old_job_r | i_activate);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (res.valid && res.last)) begin
      old_job_r <= 1'b0;
    end else if (i_activate && (req || job_busy_r)) begin
      old_job_r <= 1'b1;
    end
    old_open_r      <= i_rst_n & old_job_r & ~(res.valid & res.last);
    old_result_r    <= i_rst_n & old_result;
    req_prev_r      <= req;
    load_r          <= i_load;
    target_prev_r   <= target;
    fall_win_prev_r <= u_dut.fall_win_r;
    fall_pos_prev_r <= u_dut.fall_pos_r;
  end

  // Distances of the modelled target and of the armed fall
  assign now_full   = {time_r.ns, time_r.frac};
  assign lead       = {model_r, FRAC_W'(0)} - now_full;
  assign fall_lead  = {fall_model_r, FRAC_W'(0)} - now_full;
  assign kill       = step_r | i_stop | i_stop_keep | late;
  assign one_shot   = SYNC1_USE | (mode_r == MODE_SINGLE);
  assign pending    = running & ~check_wait_r & ~(one_shot & fired_r);
  assign due        = FINE_EN ? (lead < $signed(HIT_AHEAD)) : (lead <= 0);

  // Follow each rise hit to its output edge, or to the clock that kills it
  assign rise_seen  = sync & ~sync_prev_r;

  always_ff @(posedge i_clk) begin
    sync_prev_r <= sync;
    time_prev_r <= now_full;
    if (!i_rst_n) begin
      hit_pend_r <= 1'b0;
      hit_age_r  <= '0;
    end else if (u_dut.rise_out) begin
      hit_pend_r   <= 1'b1;
      hit_age_r    <= 2'd1;
      hit_time_r   <= now_full;
      hit_target_r <= model_r;
    end else if (hit_pend_r) begin
      if (kill || rise_seen) hit_pend_r <= 1'b0;
      if (hit_age_r != 2'd3) hit_age_r <= hit_age_r + 2'd1;
    end
  end

  // Note the clocks that may stop the channel: reset, a stop, a late target,
  // and the fall hit or a step after the one pulse of a single-shot load
  logic running_prev_r;
  logic stop_cause_r;
  logic activate_prev_r;

  always_ff @(posedge i_clk) begin
    running_prev_r  <= running;
    stop_cause_r    <= ~i_rst_n | i_stop | i_stop_keep | late |
                       ((mode_r == MODE_SINGLE) & fired_r & (u_dut.fall_hit | step_r));
    activate_prev_r <= i_rst_n & i_activate;
  end

  // Error of the placed edge, from the time of the hit with nominal ticks
  // as the placement predicts it, and from the time at the edge
  assign edge_error = hit_time_r + FULL_W'(hit_age_r - 2'd1) * FULL_W'(TICK_TS) * UNIT +
                      FULL_W'(fine) * STEP - {hit_target_r, FRAC_W'(0)};
  assign pin_error  = time_prev_r + FULL_W'(fine) * STEP - {hit_target_r, FRAC_W'(0)};

  // Properties
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      // Every cycle: the target follows the cycle, hits in the first clock
      // that it is due and only then, and its one rise lies within a fine step
      if (running && (u_dut.tgt_r >= TGT_WAIT)) assert (u_dut.target_r == model_r);
      if (pending && due && !kill) assert (edge_hit);
      if (edge_hit) assert (pending && due);
      if (rise_seen) assert (hit_pend_r);
      if (hit_pend_r) assert (hit_age_r <= (FINE_EN ? 2'd3 : 2'd1));
      if (hit_pend_r && (hit_age_r == (FINE_EN ? 2'd3 : 2'd1))) assert (rise_seen);
      if (rise_seen && FINE_EN) begin
        assert ((edge_error > -$signed(STEP)) && (edge_error <= $signed(STEP)));
        assert ((pin_error > -$signed(STEP + 2 * TRIM_CLAMP_MAX)) &&
                (pin_error <= $signed(STEP + 2 * TRIM_CLAMP_MAX)));
      end
      if (rise_seen && !FINE_EN) begin
        assert ((edge_error >= 0) && (edge_error < $signed(TICK_MAX)));
      end
      if (late) assert (check_wait_r);

      // A running channel stops only for a cause, so no pulse is lost, and a
      // code comes only in a clock in which the output changes
      if (running_prev_r && !running) assert (stop_cause_r);
      if (fine != 4'h0) assert (sync != sync_prev_r);

      // Nothing fires in the clock of a step, and no stale compare fires after it
      if (step_r) assert (!u_dut.rise_hit && !u_dut.fall_hit);
      if (check_wait_r) assert (!u_dut.rise_hit);
      if (step_prev_r) assert (!sync && (fine == 4'h0));

      // One pulse per armed target
      assert (rises_since_arm_r <= 2'd1);
      if (u_dut.rise_hit) assert (u_dut.tgt_r == TGT_ARMED);

      // Without fine codes the rise is at the first clock with time >= target
      if (!FINE_EN && (u_dut.tgt_r == TGT_ARMED) && !u_dut.fall_armed_r && !kill) begin
        assert (u_dut.rise_hit == !time_since_target[NS_W-1]);
      end

      // With fine codes the hit opens 16 steps early and the position fits
      if (FINE_EN && u_dut.rise_hit) begin
        assert ((hit_distance >= TS_W'(TICK_TS - 1)) && (hit_distance < TS_W'(2 * TICK_TS)));
      end

      // An armed target stays inside the compare window
      if ((u_dut.tgt_r == TGT_ARMED) && !step_r) begin
        assert ((armed_target_r - time_r.ns < NS_W'(WIN_NS)) ||
                (time_r.ns - armed_target_r < NS_W'(WIN_NS)));
      end

      // Codes only with fine placement
      if (!FINE_EN) assert (fine == 4'h0);

      // A result of a job requested before an activation never acts
      if (old_result) assert (!late && !new_target && !u_dut.check_ok);
      if (old_result_r && !load_r) assert (target == target_prev_r);
      if (old_result_r) begin
        assert ((u_dut.fall_win_r == fall_win_prev_r) && (u_dut.fall_pos_r == fall_pos_prev_r));
      end
      if (old_open_r) assert (!req || req_prev_r);
    end
  end

  // Distance of the armed target at a hit, floor of 2^-8 ns
  assign hit_distance = {armed_target_r, 8'h00} - {time_r.ns, time_r.frac[31:24]}
                      - TS_W'(|time_r.frac[23:0]);

  assign time_since_target = time_r.ns - armed_target_r;

  // Count output rises for each armed target
  always_ff @(posedge i_clk) begin
    step_prev_r <= step_r & i_rst_n;
    if (!i_rst_n) begin
      rises_since_arm_r <= '0;
    end else if ((u_dut.tgt_r != TGT_ARMED) && (u_dut.tgt_nxt == TGT_ARMED)) begin
      rises_since_arm_r <= '0;
      armed_target_r    <= target;
    end else if (rise_seen && (rises_since_arm_r != 2'd3)) begin
      rises_since_arm_r <= rises_since_arm_r + 2'd1;
    end
  end

  // Distances of the time of the job request, of the waiting target and of
  // the check result
  assign now_ts       = {time_r.ns, time_r.frac[FRAC_W-1-:TS_FRAC_W]};
  assign since_d      = now_ts - u_dut.job_d_r;
  assign check_lead   = {model_r, 8'h00} - u_dut.job_d_r;
  assign ahead        = u_dut.target_r - time_r.ns;
  assign ahead_folded = $signed({{2{ahead[NS_W-1]}}, ahead}) +
                        $signed({2'b00, (NS_W - SYNC_RECHECK_BIT)'(0),
                                 time_r.ns[SYNC_RECHECK_BIT-1:0]});
  assign job_open     = (u_dut.req_r || u_dut.busy_r) && !u_dut.stale_r && !u_dut.discard_r;
  assign fall_target  = u_dut.target_r + NS_W'(pulse_width_r);

  // Strengthening invariants for the induction
  always_ff @(posedge i_clk) begin
    if (!init_r) begin
      // Job bookkeeping of the channel and the stand-in
      if (u_dut.tgt_r >= TGT_WAIT) assert (!u_dut.need_r && !u_dut.req_r && !u_dut.busy_r);
      assert (u_dut.busy_r == job_busy_r);
      if (u_dut.req_r) assert (!job_busy_r);
      if (job_busy_r) assert (job_opnd_r.d == u_dut.job_d_r);
      if (u_dut.need_r || ((u_dut.req_r || u_dut.busy_r) && !u_dut.discard_r)) begin
        assert ((u_dut.tgt_r == TGT_JOB) || (u_dut.report_r && (u_dut.tgt_r == TGT_NONE)));
      end
      if (u_dut.tgt_r != TGT_NONE) assert (u_dut.run_r && !u_dut.report_r);
      if (u_dut.need_r) assert (u_dut.run_r || u_dut.report_r);
      if (u_dut.report_r) assert (!u_dut.run_r);
      if (u_dut.need_r && (u_dut.req_r || u_dut.busy_r)) assert (u_dut.stale_r || u_dut.discard_r);
      if (u_dut.fall_armed_r || u_dut.high_r) assert (u_dut.run_r);
      if ((mode_r == MODE_SINGLE) && (u_dut.fall_armed_r || u_dut.high_r)) begin
        assert (u_dut.tgt_r == TGT_NONE);
      end
      if (running && (mode_r == MODE_SINGLE) && !fired_r) assert (u_dut.tgt_r != TGT_NONE);
      if (job_busy_r && job_opnd_r.mode[0] && (job_age_r == 2'd0) && !u_dut.discard_r) begin
        assert (job_opnd_r.a == {u_dut.target_r, 8'h00});
      end
      if (job_busy_r && (job_age_r != 2'd0) && !u_dut.discard_r) begin
        assert ({u_dut.target_r, 8'h00} == job_t);
      end
      if (u_dut.req_r) assert (elapsed_r == job_wait_r + 6'd1);
      if (job_busy_r) assert (elapsed_r <= 6'(WAIT_LIMIT + 2) + 6'(job_age_r));
      if (job_open && !step_r) begin
        assert (!since_d[TS_W-1] && (since_d <= TS_W'(elapsed_r) * TS_W'(2 << TS_FRAC_W)));
      end
      assert (job_wait_r <= 6'(WAIT_LIMIT));
      if (job_busy_r) assert (job_age_r != 2'd3);
      assert (mode_r != 2'd3);
      assert (u_dut.tgt_r <= TGT_ARMED);
      if (u_dut.step_check_r) assert (check_wait_r);
      if (u_dut.report_r) assert (u_dut.step_check_r);
      if (mode_r != MODE_ACK) assert (width_r >= 18'(MIN_WIDTH_NS));
      if (mode_r != MODE_ACK) assert (pulse_width_r >= 18'(MIN_WIDTH_NS));
      if (!SYNC1_USE) assert (pulse_width_r == width_r);
      if (!SYNC1_USE && (mode_r == MODE_CYCLIC)) begin
        assert (33'(cycle_r) >= 33'(width_r) + 33'(GUARD_NS));
      end
      if (!SYNC1_USE && (mode_r == MODE_ACK)) assert (33'(cycle_r) >= 33'(MIN_WIDTH_NS + GUARD_NS));
      if (u_dut.stale_r || u_dut.discard_r) assert (u_dut.req_r || u_dut.busy_r);
      if (old_job_r) assert (u_dut.discard_r);
      if (raised_fresh_r) assert (u_dut.req_r && !u_dut.stale_r && !u_dut.discard_r);
      if (check_wait_r && running && u_dut.req_r && !u_dut.stale_r && !u_dut.discard_r) begin
        assert (raised_fresh_r);
      end

      // Operands of a live job
      if (job_busy_r && job_open && (job_age_r == 2'd0)) begin
        assert (job_opnd_r.mode[0] == (u_dut.kind_r == KIND_CHECK));
      end
      if (job_busy_r && !u_dut.discard_r && !job_opnd_r.mode[0]) begin
        assert (job_opnd_r.b == {32'h0, cycle_r, 8'h00});
      end
      if (job_busy_r && !u_dut.discard_r && (u_dut.fresh_r || (u_dut.kind_r == KIND_ADVANCE))) begin
        assert (job_opnd_r.c == {46'h0, pulse_width_r, 8'h00});
      end
      if (u_dut.fresh_r || (u_dut.kind_r == KIND_ADVANCE)) assert (pulse_width_r == width_r);

      // Waiting targets
      if ((u_dut.tgt_r == TGT_WAIT) && !step_r) begin
        assert ($signed(ahead) >= $signed(NS_W'(WAIT_AHEAD_NS)));
      end
      if ((u_dut.tgt_r == TGT_WAIT) && !step_r && !u_dut.recheck) begin
        assert (ahead_folded >= $signed((NS_W + 2)'(2 * RECHECK_NS - JOB_AGE_NS)));
      end

      // The channel's target against the cycle model
      if (running && !((u_dut.tgt_r == TGT_JOB) && (u_dut.kind_r == KIND_ADVANCE))) begin
        assert (u_dut.target_r == model_r);
      end
      if (running && (u_dut.tgt_r == TGT_JOB) && (u_dut.kind_r == KIND_ADVANCE)) begin
        assert (u_dut.target_r + NS_W'(cycle_r) == model_r);
      end
      if (running && one_shot && fired_r) begin
        assert ((u_dut.tgt_r == TGT_NONE) && !u_dut.need_r && !job_open);
      end

      // Checks, stale jobs and the state after a check
      if (granted_fresh_r) assert (job_busy_r && !u_dut.stale_r && !u_dut.discard_r);
      if (check_wait_r && running && job_busy_r && !u_dut.stale_r && !u_dut.discard_r) begin
        assert (granted_fresh_r);
      end
      if ((u_dut.tgt_r >= TGT_WAIT) && !step_r) assert (!check_wait_r);
      if ((u_dut.fall_armed_r || u_dut.high_r) && !step_r && !SYNC1_USE) assert (!check_wait_r);
      if (running && !check_wait_r && u_dut.need_r && !step_r) begin
        assert (!u_dut.req_r && !u_dut.busy_r);
        assert (lead > $signed(FULL_W'(GUARD_NS + 2) * NS));
      end
      if (running && !check_wait_r && job_open) begin
        assert ($signed(check_lead) >= $signed(GUARD_TS + TS_W'(2 << TS_FRAC_W)));
      end

      // Leads of pending and armed targets
      if (running && !check_wait_r && !step_r && !(one_shot && fired_r)) begin
        assert (u_dut.tgt_r != TGT_NONE);
      end
      if (running && !check_wait_r && !step_r && (u_dut.tgt_r == TGT_JOB)) begin
        assert (u_dut.need_r || job_open);
      end
      if (running && !check_wait_r && !step_r && (u_dut.tgt_r == TGT_JOB)) begin
        assert (lead > LEAD_MIN);
      end
      if (running && !check_wait_r && !step_r && (u_dut.tgt_r == TGT_READY)) begin
        assert ((lead > LEAD_MIN) && (lead < $signed(WINDOW)));
      end
      if (running && !step_r && (u_dut.tgt_r == TGT_ARMED)) begin
        assert ((lead >= ARMED_MIN) && (lead < $signed(WINDOW)));
      end

      // Compare values. A check of a target that has passed its first check
      // keeps the fall of that check.
      if ((u_dut.tgt_r >= TGT_WAIT) ||
          ((u_dut.tgt_r == TGT_JOB) && (u_dut.kind_r == KIND_CHECK) && !u_dut.fresh_r)) begin
        assert (u_dut.fall_win_r == {fall_target[SYNC_WINDOW_NS_W-1:0], 12'h000});
        assert (u_dut.fall_pos_r == {fall_target[0], 8'h00});
      end
      if (u_dut.tgt_r == TGT_ARMED) begin
        assert (!u_dut.fall_armed_r);
        assert (u_dut.cmp_win_r == {u_dut.target_r[SYNC_WINDOW_NS_W-1:0], 12'h000} - CMP_OFS);
        assert (u_dut.cmp_pos_r == {u_dut.target_r[0], 8'h00} - POS_OFS);
      end
      if (u_dut.fall_armed_r) begin
        assert (mode_r != MODE_ACK);
        assert (u_dut.high_r);
        assert (u_dut.cmp_win_r == {fall_model_r[SYNC_WINDOW_NS_W-1:0], 12'h000} - CMP_OFS);
        assert (u_dut.cmp_pos_r == {fall_model_r[0], 8'h00} - POS_OFS);
      end
      if (u_dut.fall_armed_r && !step_r) begin
        assert ((fall_lead >= ARMED_MIN) && (fall_lead < $signed(WINDOW)));
        if ((mode_r == MODE_CYCLIC) && !(SYNC1_USE && fired_r)) begin
          assert ($signed(model_r - fall_model_r) >= $signed(NS_W'(GUARD_NS)));
        end
      end

      // Output pipeline
      if ((u_dut.tgt_r == TGT_ARMED) || hit_pend_r) assert (rises_since_arm_r == 2'd0);
      if (u_dut.tgt_r == TGT_ARMED) assert (armed_target_r == u_dut.target_r);
      if (hit_pend_r && !rise_seen) assert (!sync && u_dut.high_r);
      if (u_dut.high_r && !hit_pend_r) assert (sync);
      if (!FINE_EN) assert (sync == u_dut.high_r);
    end
  end

  if (FINE_EN) begin : g_pipe
    logic [TS_W-1:0] hit_ceil;
    logic [     8:0] hit_pos;
    logic signed [FULL_W-1:0] defer_error;

    assign hit_ceil    = {hit_time_r[FULL_W-1-:TS_W]} + TS_W'(|hit_time_r[FRAC_W-TS_FRAC_W-1:0]);
    assign hit_pos     = 9'({hit_target_r, 8'h00} - hit_ceil) - POS_OFS;
    assign defer_error = hit_time_r + FULL_W'(2 * TICK_TS) * UNIT - {hit_target_r, FRAC_W'(0)};

    always_ff @(posedge i_clk) begin
      if (!init_r) begin
        assert ((u_dut.g_fine.stage_valid_r && !u_dut.g_fine.stage_fall_r) ==
                (hit_pend_r && (hit_age_r == 2'd1)));
        if (u_dut.g_fine.stage_valid_r && !u_dut.g_fine.stage_fall_r) begin
          assert (u_dut.g_fine.stage_pos_r == hit_pos);
          assert (($signed(hit_time_r - {hit_target_r, FRAC_W'(0)}) > -$signed(HIT_AHEAD)) &&
                  ($signed(hit_time_r - {hit_target_r, FRAC_W'(0)}) <= -$signed(HIT_AHEAD - TICK_MAX)));
        end
        if (u_dut.g_fine.defer_r && !u_dut.g_fine.defer_fall_r) begin
          assert (hit_pend_r && (hit_age_r == 2'd2));
          assert ((defer_error > -$signed(STEP)) && (defer_error <= $signed(STEP)));
        end
        if (hit_pend_r && (hit_age_r == 2'd2)) begin
          assert (rise_seen != (u_dut.g_fine.defer_r && !u_dut.g_fine.defer_fall_r));
        end
        if (sync && !u_dut.high_r) begin
          assert ((u_dut.g_fine.stage_valid_r && u_dut.g_fine.stage_fall_r) ||
                  (u_dut.g_fine.defer_r && u_dut.g_fine.defer_fall_r));
        end
        if (activate_prev_r) begin
          assert ((u_dut.g_fine.u_place.err_rise_r == 6'sd0) &&
                  (u_dut.g_fine.u_place.err_fall_r == 6'sd0));
        end
        assert ((u_dut.g_fine.u_place.err_rise_r > -6'sd30) &&
                (u_dut.g_fine.u_place.err_rise_r <= 6'sd30));
        assert ((u_dut.g_fine.u_place.err_fall_r > -6'sd30) &&
                (u_dut.g_fine.u_place.err_fall_r <= 6'sd30));
      end
    end
  end

  // Reach a whole cycle, a step in a pulse and a rise after a step
  logic [1:0] rises_r;
  logic       seen_step_r;

  always_ff @(posedge i_clk) begin
    seen_step_r <= i_rst_n & (seen_step_r | (step_r & running));
    if (!i_rst_n || (i_load && !running) || step_r) begin
      rises_r <= '0;
    end else if (rise_seen && (rises_r != 2'd3)) begin
      rises_r <= rises_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      if (CYCLE_COVER) begin
        cover (rise_seen && (rises_r == 2'd1));
      end else begin
        cover (rise_seen);
        cover (step_r && sync_prev_r);
        cover (edge_hit && seen_step_r);
        cover (i_load && running && res.valid && res.last && res.flag[0]);
        cover (i_activate && u_dut.report_r && res.valid && res.last && res.flag[0]);

        // Reach an activation that loads the channel while a pulse of the
        // earlier one is high in each mode, falling, or placed but not out
        cover (i_activate && i_load && u_dut.high_r && (mode_r == MODE_CYCLIC));
        cover (i_activate && i_load && u_dut.high_r && (mode_r == MODE_SINGLE));
        cover (i_activate && i_load && u_dut.high_r && (mode_r == MODE_ACK));
        cover (i_activate && i_load && u_dut.fall_armed_r);
        cover (i_activate && i_load && sync && !u_dut.high_r);
        if (FINE_EN) cover (i_activate && i_load && hit_pend_r && !rise_seen);
      end
    end
  end

endmodule
