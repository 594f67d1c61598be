// Otley-DC SYNC output channel

module odc_sync_chan
  import odc_pkg::*;
  import odc_seq_pkg::*;
#(
    parameter job_e JOB     = JOB_SYNC0,
    parameter bit   FINE_EN = 1'b1,
    parameter int   WIDTH_W = 18
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  systime_t                i_time,
    input  logic                    i_step,
    input  logic                    i_load,
    input  logic      [   NS_W-1:0] i_load_target,
    input  logic                    i_load_adv,
    input  logic                    i_load_step,
    input  logic                    i_stop,
    input  logic                    i_stop_keep_check,
    input  logic                    i_discard,
    input  logic                    i_auto_adv,
    input  logic                    i_single,
    input  logic                    i_ack_mode,
    input  logic                    i_ack,
    input  logic      [       31:0] i_incr,
    input  logic      [WIDTH_W-1:0] i_width,
    output logic                    o_req,
    input  logic                    i_gnt,
    output seq_opnd_t               o_opnd,
    input  seq_res_t                i_res,
    output logic                    o_sync,
    output logic      [ CODE_W-1:0] o_fine,
    output logic                    o_running,
    output logic                    o_free,
    output logic                    o_idle,
    output logic                    o_edge,
    output logic                    o_rise,
    output logic                    o_overrun,
    output logic                    o_late,
    output logic                    o_new_target,
    output logic      [   NS_W-1:0] o_target
);

  // Compare window, ns bits and a fraction of 2^-12 ns
  localparam int WIN_W = 32;
  localparam int WIN_FRAC_W = WIN_W - SYNC_WINDOW_NS_W;
  localparam int WIN_PAD_W = WIN_FRAC_W - TS_FRAC_W;
  localparam int POS_W = 1 + TS_FRAC_W;

  // Compare offset in window units. With fine codes the compare runs one
  // clock ahead and opens 16 steps early, so the placement stage sees the
  // target between one and two ticks ahead of the sampled time.
  localparam int CMP_STEPS = 32;
  localparam int POS_STEPS = 15;
  localparam logic [WIN_W-1:0] CMP_OFS =
      FINE_EN ? WIN_W'((CMP_STEPS * FINE_STEP_TS) << WIN_PAD_W) : WIN_W'(1);
  localparam logic [POS_W-1:0] POS_OFS = POS_W'(POS_STEPS * FINE_STEP_TS);

  typedef enum logic [2:0] {
    TGT_NONE,
    TGT_JOB,
    TGT_WAIT,
    TGT_READY,
    TGT_ARMED
  } tgt_e;

  typedef enum logic {
    JOB_CHECK,
    JOB_ADVANCE
  } kind_e;

  // Control state
  logic               run_r;
  logic               run_nxt;
  tgt_e               tgt_r;
  tgt_e               tgt_nxt;
  logic               fall_armed_r;
  logic               fall_armed_nxt;
  logic               high_r;
  logic               high_nxt;

  // Job state
  logic               need_r;
  logic               need_nxt;
  kind_e              kind_r;
  kind_e              kind_nxt;
  logic               req_r;
  logic               req_nxt;
  logic               busy_r;
  logic               busy_nxt;
  logic               discard_r;
  logic               discard_nxt;
  logic               stale_r;
  logic               stale_nxt;
  logic               fresh_r;
  logic               fresh_nxt;
  logic               step_check_r;
  logic               step_check_nxt;
  logic               report_r;
  logic               report_nxt;

  // Targets and compare
  logic  [  NS_W-1:0] target_r;
  logic  [  NS_W-1:0] target_nxt;
  ts_t                job_d_r;
  ts_t                job_d_nxt;
  logic  [ WIN_W-1:0] fall_win_r;
  logic  [ WIN_W-1:0] fall_win_nxt;
  logic  [ POS_W-1:0] fall_pos_r;
  logic  [ POS_W-1:0] fall_pos_nxt;
  logic  [ WIN_W-1:0] cmp_win_r;
  logic  [ WIN_W-1:0] cmp_win_nxt;
  logic  [ POS_W-1:0] cmp_pos_r;
  logic  [ POS_W-1:0] cmp_pos_nxt;
  logic               recheck_bit_r;

  // Result decode
  logic               res_mine;
  logic               res_sel0;
  logic               res_sel1;
  logic               res_last;
  logic  [ WIN_W-1:0] res_win;
  logic  [ POS_W-1:0] res_pos;
  logic  [ WIN_W-1:0] target_win;
  logic               arm_fall;
  logic  [ WIN_W-1:0] arm_win;
  logic  [ POS_W-1:0] arm_pos;
  logic               check_ok;

  // Compare
  logic  [ WIN_W-1:0] now_win;
  logic               now_win_carry;
  logic  [ WIN_W-1:0] cmp_diff;
  logic               cmp_armed;
  logic               kill;
  logic               hit;
  logic               rise_hit;
  logic               fall_hit;
  logic               rise_out;
  logic  [ POS_W-1:0] now_pos;
  logic  [ POS_W-1:0] hit_pos;
  logic               recheck;

  // Events
  logic               late;
  logic               new_target;
  logic               overrun;
  logic               ack_drop;

  // Output pipeline
  logic               edge_valid;
  logic               edge_fall;
  logic  [CODE_W-1:0] edge_code;
  logic               sync_r;
  logic               sync_nxt;
  logic  [CODE_W-1:0] fine_r;
  logic               rise_irq_r;

  // Decode results of this channel's job. Later checks of a passed target keep
  // its fall. A result in the clock of an activation belongs to an earlier job.
  assign res_mine      = i_res.valid & (i_res.job == JOB);
  assign res_sel0      = res_mine & (i_res.sel == SEL_SYNC_TARGET) & ~discard_r & ~i_discard;
  assign res_sel1      = res_mine & (i_res.sel == SEL_SYNC_END) & ~discard_r & ~i_discard & fresh_r;
  assign res_last      = res_mine & i_res.last;
  assign res_win       = {i_res.value[TS_FRAC_W+SYNC_WINDOW_NS_W-1:0], WIN_PAD_W'(0)};
  assign res_pos       = i_res.value[POS_W-1:0];

  // Form the compare value of the next arming. While a rise is armed the
  // next arming is its fall, so the choice depends on state alone and the
  // subtraction does not follow the compare.
  assign target_win    = {target_r[SYNC_WINDOW_NS_W-1:0], WIN_FRAC_W'(0)};
  assign arm_fall      = tgt_r == TGT_ARMED;
  assign arm_win       = (arm_fall ? fall_win_r : target_win) - CMP_OFS;
  assign arm_pos       = (arm_fall ? fall_pos_r : {target_r[0], TS_FRAC_W'(0)}) - POS_OFS;

  // A step in the clock of the result makes its check stale as well
  assign check_ok      = res_last & ~discard_r & ~stale_r & ~i_step & ~i_discard;
  assign late          = check_ok & i_res.flag[0];

  // Compare the window of the time with the armed value. The carry rounds
  // the time up to the window grid, so the hit means time > target - offset.
  assign now_win       = {i_time.ns[SYNC_WINDOW_NS_W-1:0], i_time.frac[FRAC_W-1-:WIN_FRAC_W]};
  assign now_win_carry = FINE_EN ? |i_time.frac[FRAC_W-WIN_FRAC_W-1:0] : 1'b0;
  assign cmp_diff      = now_win + ~cmp_win_r + WIN_W'(now_win_carry);
  assign cmp_armed     = (tgt_r == TGT_ARMED) | fall_armed_r;
  assign kill          = i_step | i_stop | i_stop_keep_check | late;
  assign hit           = cmp_armed & ~cmp_diff[WIN_W-1] & ~kill;
  assign rise_hit      = hit & ~fall_armed_r;
  assign fall_hit      = hit & fall_armed_r;
  assign rise_out      = rise_hit & ~high_r;

  // Form the target position below the next edge, floor of 2^-8 ns
  assign now_pos       = {i_time.ns[0], i_time.frac[FRAC_W-1-:TS_FRAC_W]};
  assign hit_pos       = cmp_pos_r + ~now_pos + POS_W'(~|i_time.frac[FRAC_W-TS_FRAC_W-1:0]);

  // Re-check a distant target when the window moves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recheck_bit_r <= 1'b0;
    end else begin
      recheck_bit_r <= i_time.ns[SYNC_RECHECK_BIT];
    end
  end

  assign recheck  = recheck_bit_r ^ i_time.ns[SYNC_RECHECK_BIT];
  assign ack_drop = i_ack & i_ack_mode & sync_r;

  // Channel control
  always_comb begin
    run_nxt        = run_r;
    tgt_nxt        = tgt_r;
    fall_armed_nxt = fall_armed_r;
    high_nxt       = high_r;
    need_nxt       = need_r;
    kind_nxt       = kind_r;
    req_nxt        = req_r;
    busy_nxt       = busy_r;
    discard_nxt    = discard_r;
    stale_nxt      = stale_r;
    fresh_nxt      = fresh_r;
    step_check_nxt = step_check_r;
    report_nxt     = report_r;
    target_nxt     = target_r;
    job_d_nxt      = job_d_r;
    fall_win_nxt   = fall_win_r;
    fall_pos_nxt   = fall_pos_r;
    cmp_win_nxt    = cmp_win_r;
    cmp_pos_nxt    = cmp_pos_r;
    new_target     = 1'b0;
    overrun        = 1'b0;

    // Hand over the request
    if (req_r && i_gnt) begin
      req_nxt  = 1'b0;
      busy_nxt = 1'b1;
    end

    // Take the results. An advanced target is kept even when its check is
    // stale, so a repeated job only checks it.
    if (res_sel0) begin
      target_nxt = i_res.value[TS_W-1:TS_FRAC_W];
      if (kind_r == JOB_ADVANCE) begin
        fresh_nxt = 1'b1;
        kind_nxt  = JOB_CHECK;
      end
    end
    if (res_sel1) begin
      fall_win_nxt = res_win;
      fall_pos_nxt = res_pos;
    end
    if (res_last) begin
      busy_nxt    = 1'b0;
      discard_nxt = 1'b0;
      stale_nxt   = 1'b0;
    end
    if (check_ok) begin
      step_check_nxt = 1'b0;
      report_nxt     = 1'b0;
    end
    if (check_ok && !i_res.flag[0] && !report_r) begin
      tgt_nxt = i_res.flag[1] ? TGT_READY : TGT_WAIT;
      if (fresh_r) begin
        new_target = 1'b1;
        fresh_nxt  = 1'b0;
      end
    end

    // Arm the rise once the compare is free
    if (run_r && (tgt_r == TGT_READY) && !fall_armed_r) begin
      tgt_nxt     = TGT_ARMED;
      cmp_win_nxt = arm_win;
      cmp_pos_nxt = arm_pos;
    end

    // Ask again for a target beyond the window
    if (run_r && (tgt_r == TGT_WAIT) && recheck) begin
      tgt_nxt  = TGT_JOB;
      need_nxt = 1'b1;
      kind_nxt = JOB_CHECK;
    end

    // Act on a compare hit
    if (fall_hit) begin
      fall_armed_nxt = 1'b0;
      high_nxt       = 1'b0;
      if (i_single) begin
        run_nxt = 1'b0;
      end
    end
    if (rise_hit) begin
      tgt_nxt = TGT_NONE;
      if (high_r) begin
        overrun = 1'b1;
      end else begin
        high_nxt = 1'b1;
        if (!i_ack_mode) begin
          fall_armed_nxt = 1'b1;
          cmp_win_nxt    = arm_win;
          cmp_pos_nxt    = arm_pos;
        end
      end
      if (i_auto_adv) begin
        tgt_nxt  = TGT_JOB;
        need_nxt = 1'b1;
        kind_nxt = JOB_ADVANCE;
      end
    end
    if (ack_drop) begin
      high_nxt = 1'b0;
    end

    // Raise a pending request and take the time with it
    if (need_r && !req_r && !busy_r && !i_step) begin
      req_nxt   = 1'b1;
      need_nxt  = 1'b0;
      job_d_nxt = {i_time.ns, i_time.frac[FRAC_W-1-:TS_FRAC_W]};
    end

    // Disarm on a step and check the target again from the new time
    if (i_step) begin
      fall_armed_nxt = 1'b0;
      high_nxt       = 1'b0;
      if ((req_r || busy_r) && !discard_r) begin
        need_nxt = 1'b1;
        if (!res_last) begin
          stale_nxt = 1'b1;
        end
      end
      if ((tgt_r == TGT_WAIT) || (tgt_r == TGT_READY) || (tgt_r == TGT_ARMED)) begin
        tgt_nxt  = TGT_JOB;
        need_nxt = 1'b1;
        kind_nxt = JOB_CHECK;
      end
      if (i_single && (tgt_r == TGT_NONE) && !need_r) begin
        run_nxt = 1'b0;
      end
      if (tgt_nxt == TGT_JOB) begin
        step_check_nxt = 1'b1;
      end
    end

    // Stop, by command or on a late target. A stop that keeps the check lets
    // the check that a step requested finish, only to report a late target.
    if (i_stop || i_stop_keep_check || late) begin
      run_nxt        = 1'b0;
      tgt_nxt        = TGT_NONE;
      fall_armed_nxt = 1'b0;
      high_nxt       = 1'b0;
      if (i_stop_keep_check && !i_stop && !late && step_check_nxt) begin
        report_nxt = 1'b1;
      end else begin
        need_nxt       = 1'b0;
        stale_nxt      = 1'b0;
        step_check_nxt = 1'b0;
        report_nxt     = 1'b0;
        req_nxt        = req_r & ~i_gnt;
        if ((req_r || busy_r) && !res_last) begin
          discard_nxt = 1'b1;
        end
      end
    end

    // Drop every job of the earlier activation, a reported check included
    if (i_discard) begin
      need_nxt       = 1'b0;
      stale_nxt      = 1'b0;
      step_check_nxt = 1'b0;
      report_nxt     = 1'b0;
      req_nxt        = req_r & ~i_gnt;
      if ((req_r || busy_r) && !res_last) begin
        discard_nxt = 1'b1;
      end
    end

    // Load a new target and check it. A load that a step held back keeps
    // the check of that step.
    if (i_load) begin
      step_check_nxt = i_load_step;
      report_nxt     = 1'b0;
      run_nxt        = 1'b1;
      target_nxt     = i_load_target;
      tgt_nxt        = TGT_JOB;
      need_nxt       = 1'b1;
      kind_nxt       = i_load_adv ? JOB_ADVANCE : JOB_CHECK;
      fresh_nxt      = ~i_load_adv;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      tgt_r        <= TGT_NONE;
      fall_armed_r <= 1'b0;
      high_r       <= 1'b0;
      need_r       <= 1'b0;
      kind_r       <= JOB_CHECK;
      req_r        <= 1'b0;
      busy_r       <= 1'b0;
      discard_r    <= 1'b0;
      stale_r      <= 1'b0;
      fresh_r      <= 1'b0;
      step_check_r <= 1'b0;
      report_r     <= 1'b0;
      // Reset the target too, because the NEXT registers show it
      target_r     <= '0;
    end else begin
      run_r        <= run_nxt;
      tgt_r        <= tgt_nxt;
      fall_armed_r <= fall_armed_nxt;
      high_r       <= high_nxt;
      need_r       <= need_nxt;
      kind_r       <= kind_nxt;
      req_r        <= req_nxt;
      busy_r       <= busy_nxt;
      discard_r    <= discard_nxt;
      stale_r      <= stale_nxt;
      fresh_r      <= fresh_nxt;
      step_check_r <= step_check_nxt;
      report_r     <= report_nxt;
      target_r     <= target_nxt;
    end
  end

  // Datapath registers need no reset, every use is guarded by control state
  always_ff @(posedge i_clk) begin
    job_d_r    <= job_d_nxt;
    fall_win_r <= fall_win_nxt;
    fall_pos_r <= fall_pos_nxt;
    cmp_win_r  <= cmp_win_nxt;
    cmp_pos_r  <= cmp_pos_nxt;
  end

  // Job operands
  always_comb begin
    o_opnd      = '0;
    o_opnd.a    = {target_r, TS_FRAC_W'(0)};
    o_opnd.b    = {(NS_W - $bits(i_incr))'(0), i_incr, TS_FRAC_W'(0)};
    o_opnd.c    = {(NS_W - WIDTH_W)'(0), i_width, TS_FRAC_W'(0)};
    o_opnd.d    = job_d_r;
    o_opnd.mode = (kind_r == JOB_CHECK) ? MODE_SYNC_CHECK : MODE_SYNC_ADVANCE;
  end

  assign o_req = req_r;

  // Edge timing
  if (FINE_EN) begin : g_fine
    logic              stage_valid_r;
    logic              stage_fall_r;
    logic [ POS_W-1:0] stage_pos_r;
    logic              defer_r;
    logic              defer_fall_r;
    logic              place_valid;
    logic              place_defer;
    logic [CODE_W-1:0] place_code;
    logic              place_fall;

    // Register the hit and its position
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_valid_r <= 1'b0;
        stage_fall_r  <= 1'b0;
        stage_pos_r   <= '0;
      end else begin
        stage_valid_r <= rise_out | fall_hit;
        stage_fall_r  <= fall_hit;
        stage_pos_r   <= hit_pos;
      end
    end

    odc_sync_place #(
        .POS_W(POS_W)
    ) u_place (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_discard),
        .i_valid(stage_valid_r & ~kill),
        .i_fall (stage_fall_r),
        .i_pos  (stage_pos_r),
        .o_valid(place_valid),
        .o_defer(place_defer),
        .o_code (place_code),
        .o_fall (place_fall)
    );

    // Hold an edge that falls on code 16 for the next clock, at code 0
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        defer_r      <= 1'b0;
        defer_fall_r <= 1'b0;
      end else begin
        defer_r      <= place_defer & ~kill;
        defer_fall_r <= place_fall;
      end
    end

    assign edge_valid = place_valid | (defer_r & ~kill);
    assign edge_fall  = place_valid ? place_fall : defer_fall_r;
    assign edge_code  = place_valid ? place_code : '0;
  end else begin : g_coarse
    logic unused_pos;

    assign unused_pos = ^{hit_pos, cmp_pos_r};
    assign edge_valid = rise_out | fall_hit;
    assign edge_fall  = fall_hit;
    assign edge_code  = '0;
  end

  // Drive the output
  always_comb begin
    if (kill || ack_drop) begin
      sync_nxt = 1'b0;
    end else if (edge_valid) begin
      sync_nxt = ~edge_fall;
    end else begin
      sync_nxt = sync_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r     <= 1'b0;
      fine_r     <= '0;
      rise_irq_r <= 1'b0;
    end else begin
      sync_r     <= sync_nxt;
      fine_r     <= (edge_valid && !kill) ? edge_code : '0;
      rise_irq_r <= sync_nxt & ~sync_r;
    end
  end

  assign o_sync       = sync_r;
  assign o_fine       = fine_r;
  assign o_running    = run_r;
  assign o_free       = (tgt_r == TGT_NONE) & ~need_r & ~req_r & ~busy_r;
  assign o_idle       = o_free & ~fall_armed_r & ~high_r & ~sync_r;
  assign o_edge       = rise_hit;
  assign o_rise       = rise_irq_r;
  assign o_overrun    = overrun;
  assign o_late       = late;
  assign o_new_target = new_target;
  assign o_target     = target_r;

`ifndef SYNTHESIS
  // verilator coverage_off
  localparam logic [NS_W-1:0] HALF_WINDOW_NS = NS_W'(1 << (SYNC_WINDOW_NS_W - 1));

  logic       sva_after_step_r;
  logic [1:0] sva_rises_r;
  logic       sva_sync_prev_r;

  // Track a step until a check that was requested after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_after_step_r <= 1'b0;
    end else if (i_step) begin
      sva_after_step_r <= 1'b1;
    end else if (check_ok) begin
      sva_after_step_r <= 1'b0;
    end
  end

  // Count output rises since the rise compare was last armed
  always_ff @(posedge i_clk) begin
    sva_sync_prev_r <= sync_r;
    if (!i_rst_n) begin
      sva_rises_r <= '0;
    end else if ((tgt_r != TGT_ARMED) && (tgt_nxt == TGT_ARMED)) begin
      sva_rises_r <= '0;
    end else if (sync_r && !sva_sync_prev_r && (sva_rises_r != 2'd3)) begin
      sva_rises_r <= sva_rises_r + 2'd1;
    end
  end

  a_one_pulse_per_arming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_rises_r <= 2'd1);

  a_no_stale_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise_hit |-> !sva_after_step_r);

  a_armed_inside_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tgt_r == TGT_ARMED) && !i_step |->
    (NS_W'(i_time.ns - target_r) < HALF_WINDOW_NS) || (NS_W'(target_r - i_time.ns) < HALF_WINDOW_NS));

  // Each checked target gives at most one rise compare hit: after a hit the
  // next one needs a new check or a load
  logic sva_hit_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_hit_taken_r <= 1'b0;
    end else if (rise_hit) begin
      sva_hit_taken_r <= 1'b1;
    end else if (check_ok || i_load) begin
      sva_hit_taken_r <= 1'b0;
    end
  end

  a_one_rise_per_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise_hit |-> !sva_hit_taken_r);

  // A fine code only in a clock in which the output changes, as the delay
  // cell takes it
  a_code_with_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fine != '0) |-> (o_sync != sva_sync_prev_r));

  a_rise_out_needs_armed_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rise_out |-> (tgt_r == TGT_ARMED) && !fall_armed_r && run_r);

  // Mark the clock after a step
  logic sva_after_step_clock_r;

  always_ff @(posedge i_clk) begin
    sva_after_step_clock_r <= i_rst_n & i_step;
  end

  a_no_edge_in_step_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_after_step_clock_r |-> !o_sync && (o_fine == '0));

  // Compute the wide differences inside the consequents, so the simulator
  // evaluates them only in the clocks in which the antecedent holds
  if (FINE_EN) begin : g_assert_fine
    a_errors_cleared_at_activation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_discard |=> (g_fine.u_place.err_rise_r == '0) && (g_fine.u_place.err_fall_r == '0));

    a_rise_hit_one_tick_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rise_hit |-> ((TS_W'({target_r, TS_FRAC_W'(0)} - {i_time.ns, i_time.frac[FRAC_W-1-:TS_FRAC_W]}
                         - TS_W'(|i_time.frac[FRAC_W-TS_FRAC_W-1:0])) inside
                    {[TS_W'(TICK_TS - 1) : TS_W'(2 * TICK_TS - 1)]})));
  end else begin : g_assert_exact
    a_rise_at_first_edge_past_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tgt_r == TGT_ARMED) && !fall_armed_r && !kill |->
      rise_hit == ($signed(
        NS_W'(i_time.ns - target_r)
    ) >= 0));
  end

  // Without fine codes the falling compare hits in the first clock at or past
  // the pulse end E = T + width, with the width that the first job of T read
  if (!FINE_EN) begin : g_assert_coarse
    logic [WIDTH_W-1:0] sva_job_width_r;
    logic [   NS_W-1:0] sva_end_r;
    logic [   NS_W-1:0] sva_since_end;

    always_ff @(posedge i_clk) begin
      if (req_r && i_gnt && ((kind_r == JOB_ADVANCE) || fresh_r)) begin
        sva_job_width_r <= i_width;
      end
      if (rise_out && !i_ack_mode) begin
        sva_end_r <= target_r + NS_W'(sva_job_width_r);
      end
    end

    assign sva_since_end = i_time.ns - sva_end_r;

    always @(posedge i_clk) begin
      if (i_rst_n && fall_armed_r && !kill) begin
        a_fall_at_first_edge_past_end : assert (fall_hit == !sva_since_end[NS_W-1]);
      end
    end
  end

  // A target beyond the window stays ahead by the re-check interval less four
  // sequencer budgets, so it is checked again long before the guard interval
  localparam logic signed [NS_W-1:0] WAIT_AHEAD_NS =
      NS_W'((1 << SYNC_RECHECK_BIT) - 4 * SEQ_BUDGET);

  a_wait_target_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tgt_r == TGT_WAIT) && !i_step |-> $signed(
      NS_W'(target_r - i_time.ns)
  ) >= WAIT_AHEAD_NS);

  // A load that advances reads shift and width in the grant clocks of the jobs
  // that give its target and fall, so neither may change from the clock after
  // the load until the target has passed its first check
  logic               sva_adv_load_r;
  logic [       31:0] sva_load_incr_r;
  logic [WIDTH_W-1:0] sva_load_width_r;
  logic [       31:0] sva_held_incr;
  logic [WIDTH_W-1:0] sva_held_width;

  always_ff @(posedge i_clk) begin
    sva_adv_load_r <= i_rst_n & i_load & i_load_adv;
    if (sva_adv_load_r) begin
      sva_load_incr_r  <= i_incr;
      sva_load_width_r <= i_width;
    end
  end

  assign sva_held_incr  = sva_adv_load_r ? i_incr : sva_load_incr_r;
  assign sva_held_width = sva_adv_load_r ? i_width : sva_load_width_r;

  a_config_held_to_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_adv && req_r && i_gnt && ((kind_r == JOB_ADVANCE) || fresh_r) |->
    (i_incr == sva_held_incr) && (i_width == sva_held_width));

  // Mark the clock after a request waits
  logic sva_req_wait_r;

  always_ff @(posedge i_clk) begin
    sva_req_wait_r <= i_rst_n & req_r & ~i_gnt;
  end

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_req_wait_r |-> req_r);

  // Copy the operands only in a clock whose request waits, and compare them
  // in the clock after it
  logic                       sva_opnd_wait_r;
  logic [$bits(o_opnd.a)-1:0] sva_opnd_a_r;
  logic [$bits(o_opnd.d)-1:0] sva_opnd_d_r;

  always_ff @(posedge i_clk) begin
    sva_opnd_wait_r <= i_rst_n & req_r & ~i_gnt & ~discard_r & ~i_stop;
    if (req_r && !i_gnt && !discard_r && !i_stop) begin
      sva_opnd_a_r <= o_opnd.a;
      sva_opnd_d_r <= o_opnd.d;
    end
  end

  a_operands_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_opnd_wait_r |-> (o_opnd.a === sva_opnd_a_r) && (o_opnd.d === sva_opnd_d_r));

  a_grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt |-> req_r);

  a_single_armed_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((tgt_r == TGT_ARMED) && fall_armed_r));

  // An activation ends the pulse of the earlier one, so no fall is armed in
  // acknowledged mode
  a_no_fall_in_ack_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_mode |-> !fall_armed_r);

  always @(posedge i_clk) begin
    if (i_rst_n && res_mine && (i_res.sel != SEL_SYNC_REMAIN)) begin
      a_whole_ns_targets : assert (i_res.value[TS_FRAC_W-1:0] == '0);
    end
  end

  // A job issued before an activation never acts in or after its clock. The
  // model follows jobs by handshake alone: a job is issued from its request to
  // its last result, and an activation that finds one issued makes it old.
  logic sva_granted_r;
  logic sva_old_r;
  logic sva_issued;
  logic sva_old_result;

  assign sva_issued     = o_req | sva_granted_r;
  assign sva_old_result = res_mine & (sva_old_r | i_discard);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_granted_r <= 1'b0;
      sva_old_r     <= 1'b0;
    end else if (res_last) begin
      sva_granted_r <= 1'b0;
      sva_old_r     <= 1'b0;
    end else begin
      if (o_req && i_gnt) begin
        sva_granted_r <= 1'b1;
      end
      if (i_discard && sva_issued) begin
        sva_old_r <= 1'b1;
      end
    end
  end

  a_old_result_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_old_result |-> !o_late && !o_new_target && !check_ok);

  // Copy the target and fall compare in the clock of an old result
  logic                         sva_old_seen_r;
  logic                         sva_old_no_load_r;
  logic [             NS_W-1:0] sva_old_target_r;
  logic [$bits(fall_win_r)-1:0] sva_old_fall_win_r;
  logic [$bits(fall_pos_r)-1:0] sva_old_fall_pos_r;

  always_ff @(posedge i_clk) begin
    sva_old_seen_r    <= i_rst_n & sva_old_result;
    sva_old_no_load_r <= i_rst_n & sva_old_result & ~i_load;
    if (sva_old_result) begin
      sva_old_target_r   <= o_target;
      sva_old_fall_win_r <= fall_win_r;
      sva_old_fall_pos_r <= fall_pos_r;
    end
  end

  a_old_result_keeps_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_old_no_load_r |-> o_target == sva_old_target_r);

  a_old_result_keeps_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_old_seen_r |-> (fall_win_r === sva_old_fall_win_r) && (fall_pos_r === sva_old_fall_pos_r));

  // Mark the clock after an old job is open, with the request before it
  logic sva_old_open_r;
  logic sva_req_prev_r;

  always_ff @(posedge i_clk) begin
    sva_old_open_r <= i_rst_n & sva_old_r & ~res_last;
    sva_req_prev_r <= o_req;
  end

  a_new_request_after_old_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_old_open_r |-> !(o_req && !sva_req_prev_r));

  // One rise per cycle, in units of 2^-32 ns
  localparam int SVA_FULL_W = NS_W + FRAC_W;
  localparam logic [SVA_FULL_W-1:0] SVA_UNIT = SVA_FULL_W'(1) << (FRAC_W - TS_FRAC_W);
  localparam logic signed [SVA_FULL_W-1:0] SVA_STEP = SVA_FULL_W'(FINE_STEP_TS) * SVA_UNIT;
  localparam logic signed [SVA_FULL_W-1:0] SVA_HIT_AHEAD = SVA_FULL_W'(2 * TICK_TS) * SVA_UNIT;
  localparam logic signed [SVA_FULL_W-1:0] SVA_TICK_MAX =
      (SVA_FULL_W'(1) << FRAC_W) + SVA_FULL_W'(NOMINAL_FRAC) + SVA_FULL_W'(TRIM_CLAMP_MAX);
  localparam logic signed [SVA_FULL_W-1:0] SVA_PIN_MAX = SVA_STEP + SVA_FULL_W'(2 * TRIM_CLAMP_MAX);
  localparam logic [1:0] SVA_RISE_LATENCY = FINE_EN ? 2'd3 : 2'd1;

  logic                         sva_advance_r;
  logic                         sva_fired_r;
  logic                         sva_check_wait_r;
  logic        [      NS_W-1:0] sva_model_r;
  logic        [SVA_FULL_W-1:0] sva_now;
  logic signed [SVA_FULL_W-1:0] sva_lead;
  logic                         sva_pending;
  logic                         sva_due;
  logic                         sva_rise_seen;
  logic                         sva_hit_pend_r;
  logic        [           1:0] sva_hit_age_r;
  logic        [SVA_FULL_W-1:0] sva_hit_time_r;
  logic        [      NS_W-1:0] sva_hit_target_r;
  logic signed [SVA_FULL_W-1:0] sva_edge_error;

  // Model the targets: the loaded one, advanced by the increment in force
  // in the clock after each advance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_advance_r <= 1'b0;
      sva_fired_r   <= 1'b0;
    end else if (i_load) begin
      sva_model_r   <= i_load_target;
      sva_advance_r <= i_load_adv;
      sva_fired_r   <= 1'b0;
    end else begin
      if (sva_advance_r) begin
        sva_model_r <= sva_model_r + NS_W'(i_incr);
      end
      sva_advance_r <= rise_hit & i_auto_adv;
      if (rise_hit) begin
        sva_fired_r <= 1'b1;
      end
    end
  end

  // A running channel stops only for a stop, a late target, or the fall hit
  // or a step after the one pulse of a single-shot load
  a_stop_has_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && !run_nxt |->
    i_stop || i_stop_keep_check || late || (i_single && sva_fired_r && (fall_hit || i_step)));

  // Mark a target unchecked from a load or a step to the check after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_check_wait_r <= 1'b0;
    end else if (i_load || i_step) begin
      sva_check_wait_r <= 1'b1;
    end else if (check_ok) begin
      sva_check_wait_r <= 1'b0;
    end
  end

  assign sva_now = {i_time.ns, i_time.frac};
  assign sva_lead = {sva_model_r, FRAC_W'(0)} - sva_now;
  assign sva_pending = run_r & ~sva_check_wait_r & ~sva_advance_r & ~(sva_fired_r & ~i_auto_adv);
  assign sva_due = FINE_EN ? (sva_lead < SVA_HIT_AHEAD) : (sva_lead <= 0);
  assign sva_rise_seen = sync_r & ~sva_sync_prev_r;

  // Follow each rise hit to its output edge or to the clock that kills it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_hit_pend_r <= 1'b0;
      sva_hit_age_r  <= '0;
    end else if (rise_out) begin
      sva_hit_pend_r   <= 1'b1;
      sva_hit_age_r    <= 2'd1;
      sva_hit_time_r   <= sva_now;
      sva_hit_target_r <= sva_model_r;
    end else if (sva_hit_pend_r) begin
      if (kill || sva_rise_seen) begin
        sva_hit_pend_r <= 1'b0;
      end
      if (sva_hit_age_r != 2'd3) begin
        sva_hit_age_r <= sva_hit_age_r + 2'd1;
      end
    end
  end

  // Measure the edge from the hit with nominal ticks, as the placement
  // predicts it, and at the pin with the trim of the ticks in between
  assign sva_edge_error = sva_hit_time_r
                        + SVA_FULL_W'(sva_hit_age_r - 2'd1) * SVA_FULL_W'(TICK_TS) * SVA_UNIT
                        + SVA_FULL_W'(fine_r) * SVA_STEP - {sva_hit_target_r, FRAC_W'(0)};

  a_target_follows_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && ((tgt_r == TGT_WAIT) || (tgt_r == TGT_READY) || (tgt_r == TGT_ARMED)) |->
    target_r == sva_model_r);

  a_hit_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_pending && sva_due && !kill |-> rise_hit);

  a_hit_only_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise_hit |-> sva_pending && sva_due);

  a_rise_from_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_rise_seen |-> sva_hit_pend_r);

  a_hit_makes_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_hit_pend_r |-> (sva_hit_age_r < SVA_RISE_LATENCY) ||
                       ((sva_hit_age_r == SVA_RISE_LATENCY) && sva_rise_seen));

  a_late_only_on_first_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late |-> sva_check_wait_r);

  if (FINE_EN) begin : g_assert_rise_fine
    logic [SVA_FULL_W-1:0] sva_time_prev_r;

    always_ff @(posedge i_clk) begin
      sva_time_prev_r <= sva_now;
    end

    // Take the pin error only in a rise clock, because the time of the clock
    // before changes in every clock
    function automatic logic signed [SVA_FULL_W-1:0] sva_pin_error(
        input logic [SVA_FULL_W-1:0] time_prev, input logic [CODE_W-1:0] fine,
        input logic [NS_W-1:0] target);
      return time_prev + SVA_FULL_W'(fine) * SVA_STEP - {target, FRAC_W'(0)};
    endfunction

    a_rise_within_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_rise_seen |-> (sva_edge_error > -SVA_STEP) && (sva_edge_error <= SVA_STEP));

    a_rise_pin_within_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_rise_seen |-> (sva_pin_error(
        sva_time_prev_r, fine_r, sva_hit_target_r
    ) > -SVA_PIN_MAX) && (sva_pin_error(
        sva_time_prev_r, fine_r, sva_hit_target_r
    ) <= SVA_PIN_MAX));
  end else begin : g_assert_rise_coarse
    a_rise_within_tick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_rise_seen |-> (sva_edge_error >= 0) && (sva_edge_error < SVA_TICK_MAX));
  end
  // verilator coverage_on
`endif

endmodule
