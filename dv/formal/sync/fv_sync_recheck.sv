// SYNC re-check proof harness

module fv_sync_recheck
  import odc_pkg::*;
#(
    parameter bit FINE_EN = 1'b0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_step,
    input logic        [  NS_W-1:0] i_step_ns,
    input logic        [FRAC_W-1:0] i_step_frac,
    input logic signed [      15:0] i_trim,
    input logic                     i_load,
    input logic        [  NS_W-1:0] i_load_target,
    input logic                     i_load_adv,
    input logic                     i_stop,
    input logic                     i_stop_keep,
    input logic                     i_ack,
    input logic        [       1:0] i_mode,
    input logic        [      31:0] i_cycle,
    input logic        [      17:0] i_width,
    input logic                     i_gnt,
    input logic        [  NS_W-1:0] i_init_ns,
    input logic        [FRAC_W-1:0] i_init_frac
);

  // The stand-in sequencer answers within the budget, counted from the clock
  // in which the channel takes the time for its request
  localparam int WAIT_LIMIT = SEQ_BUDGET - 5;
  localparam int WIN_NS = 1 << (SYNC_WINDOW_NS_W - 1);
  localparam logic [TS_W-1:0] GUARD_TS = TS_W'(SYNC_GUARD_NS) << TS_FRAC_W;
  localparam logic [TS_W-1:0] WIN_TS = TS_W'(WIN_NS) << TS_FRAC_W;
  localparam logic [2:0] TGT_WAIT = 3'd2;

  // A waiting target stays this far ahead, the re-check interval less four
  // budgets of at most 2 ns a clock
  localparam int RECHECK_NS = 1 << SYNC_RECHECK_BIT;
  localparam int WAIT_AHEAD_NS = RECHECK_NS - 4 * SEQ_BUDGET;

  // Time that a job may have aged by its last result, with one clock to spare
  localparam int JOB_AGE_NS = 2 * (SEQ_BUDGET + 1);

  logic                    init_r = 1'b1;
  systime_t                time_r;
  logic                    step_r;
  logic      [        1:0] mode_r;
  logic      [       31:0] cycle_r;
  logic      [       17:0] width_r;

  logic                    req;
  seq_opnd_t               opnd;
  seq_res_t                res;
  logic                    gnt;
  logic                    sync;
  logic      [        3:0] fine;
  logic                    running;
  logic                    free;
  logic                    idle;
  logic                    edge_hit;
  logic                    rise;
  logic                    overrun;
  logic                    late;
  logic                    new_target;
  logic      [   NS_W-1:0] target;

  // Sequencer stand-in
  logic                    job_busy_r;
  logic      [        1:0] job_age_r;
  logic      [        5:0] job_wait_r;
  logic      [        5:0] elapsed_r;
  seq_opnd_t               job_opnd_r;
  ts_t                     job_t;
  ts_t                     job_e;
  ts_t                     job_r;

  // Distances
  ts_t                     now_ts;
  ts_t                     since_d;
  logic      [   NS_W-1:0] ahead;
  logic signed [NS_W+1:0]  ahead_folded;
  logic                    job_open;

  odc_sync_chan #(
      .JOB    (JOB_SYNC0),
      .FINE_EN(FINE_EN),
      .WIDTH_W(18)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (time_r),
      .i_step       (step_r),
      .i_load       (i_load),
      .i_load_target(i_load_target),
      .i_load_adv   (i_load_adv),
      .i_load_step  (1'b0),
      .i_stop       (i_stop),
      .i_stop_keep_check(i_stop_keep),
      .i_discard    (i_load),
      .i_auto_adv   (mode_r != 2'd1),
      .i_single     (mode_r == 2'd1),
      .i_ack_mode   (mode_r == 2'd2),
      .i_ack        (i_ack),
      .i_incr       (cycle_r),
      .i_width      (width_r),
      .o_req        (req),
      .i_gnt        (gnt),
      .o_opnd       (opnd),
      .i_res        (res),
      .o_sync       (sync),
      .o_fine       (fine),
      .o_running    (running),
      .o_free       (free),
      .o_idle       (idle),
      .o_edge       (edge_hit),
      .o_rise       (rise),
      .o_overrun    (overrun),
      .o_late       (late),
      .o_new_target (new_target),
      .o_target     (target)
  );

  // Time base: any start, trimmed ticks, and steps to any value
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
                                  {NS_W'(1), NOMINAL_FRAC + FRAC_W'(signed'(i_trim))};
      step_r <= 1'b0;
    end
  end

  // Configuration, fixed after reset
  always_ff @(posedge i_clk) begin
    if (init_r) begin
      mode_r  <= i_mode;
      cycle_r <= i_cycle;
      width_r <= i_width;
    end
  end

  // Grant at any clock, at the latest after the wait limit; results follow the grant
  assign gnt = req & ~job_busy_r & (i_gnt | (job_wait_r >= 6'(WAIT_LIMIT)));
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

  // Inputs as the parent drives them
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_load) assume (!running && !i_stop && !i_stop_keep);
  end

  // Distances of the time of the job request and of the waiting target
  assign now_ts = {time_r.ns, time_r.frac[FRAC_W-1-:TS_FRAC_W]};
  assign since_d = now_ts - u_dut.job_d_r;
  assign ahead = u_dut.target_r - time_r.ns;
  assign ahead_folded = $signed({{2{ahead[NS_W-1]}}, ahead}) +
                        $signed({2'b00, (NS_W - SYNC_RECHECK_BIT)'(0), time_r.ns[SYNC_RECHECK_BIT-1:0]});
  assign job_open = (u_dut.req_r || u_dut.busy_r) && !u_dut.stale_r && !u_dut.discard_r;

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      // A target beyond the window is re-checked long before it comes within the guard
      if ((u_dut.tgt_r == TGT_WAIT) && !step_r) begin
        assert ($signed(ahead) >= $signed(NS_W'(WAIT_AHEAD_NS)));
      end

      // Until the re-check the target keeps its lead over the last window boundary
      if ((u_dut.tgt_r == TGT_WAIT) && !step_r && !u_dut.recheck) begin
        assert (ahead_folded >= $signed((NS_W + 2)'(2 * RECHECK_NS - JOB_AGE_NS)));
      end

      // A waiting channel has no job, and the stand-in tracks the channel's job
      if (u_dut.tgt_r == TGT_WAIT) assert (!u_dut.need_r && !u_dut.req_r && !u_dut.busy_r);
      assert (u_dut.busy_r == job_busy_r);
      if (u_dut.req_r) assert (!job_busy_r);
      if (job_busy_r) assert (job_opnd_r.d == u_dut.job_d_r);
      if (u_dut.need_r || ((u_dut.req_r || u_dut.busy_r) && !u_dut.discard_r)) begin
        assert ((u_dut.tgt_r == 3'd1) || (u_dut.report_r && (u_dut.tgt_r == 3'd0)));
      end
      if (u_dut.tgt_r != 3'd0) assert (u_dut.run_r && !u_dut.report_r);
      if (u_dut.need_r) assert (u_dut.run_r || u_dut.report_r);
      if (u_dut.report_r) assert (!u_dut.run_r);
      if (u_dut.need_r && (u_dut.req_r || u_dut.busy_r)) assert (u_dut.stale_r || u_dut.discard_r);
      if (u_dut.fall_armed_r || u_dut.high_r) assert (u_dut.run_r);
      if ((mode_r == 2'd1) && (u_dut.fall_armed_r || u_dut.high_r)) assert (u_dut.tgt_r == 3'd0);
      if (job_busy_r && job_opnd_r.mode[0] && (job_age_r == 2'd0) && !u_dut.discard_r) begin
        assert (job_opnd_r.a == {u_dut.target_r, 8'h00});
      end
      if (job_busy_r && (job_age_r != 2'd0) && !u_dut.discard_r) begin
        assert ({u_dut.target_r, 8'h00} == job_t);
      end

      // A live job took its time at most 2 ns a clock ago, within the budget
      if (u_dut.req_r) assert (elapsed_r == job_wait_r + 6'd1);
      if (job_busy_r) assert (elapsed_r <= 6'(WAIT_LIMIT + 2) + 6'(job_age_r));
      if (job_open && !step_r) begin
        assert (!since_d[TS_W-1] && (since_d <= TS_W'(elapsed_r) * TS_W'(2 << TS_FRAC_W)));
      end
      assert (job_wait_r <= 6'(WAIT_LIMIT));

      // Reach a waiting target and its re-check
      cover ((u_dut.tgt_r == TGT_WAIT) && u_dut.recheck);
    end
  end

endmodule
