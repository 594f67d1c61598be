// SYNC channel proof harness

module fv_sync_chan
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
    input logic        [       5:0] i_load_ahead,
    input logic                     i_stop,
    input logic                     i_stop_keep,
    input logic                     i_ack,
    input logic        [       1:0] i_mode,
    input logic        [       5:0] i_cycle_extra,
    input logic        [       3:0] i_width_extra,
    input logic                     i_gnt,
    input logic        [  NS_W-1:0] i_init_ns,
    input logic        [FRAC_W-1:0] i_init_frac
);

  // Reduced guard and a fast sequencer, so that targets come within the proof depth
  localparam int GUARD_NS = 16;
  localparam int WIDTH_W = 18;
  localparam int WIN_NS = 1 << (SYNC_WINDOW_NS_W - 1);
  localparam logic [TS_W-1:0] GUARD_TS = TS_W'(GUARD_NS) << TS_FRAC_W;
  localparam logic [TS_W-1:0] WIN_TS = TS_W'(WIN_NS) << TS_FRAC_W;

  logic                    init_r = 1'b1;
  systime_t                time_r;
  logic                    step_r;
  logic      [        1:0] mode_r;
  logic      [       31:0] cycle_r;
  logic      [WIDTH_W-1:0] width_r;

  logic                    req;
  seq_opnd_t               opnd;
  seq_res_t                res;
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

  // Sequencer stand-in state
  logic                    job_busy_r;
  logic      [        2:0] job_age_r;
  seq_opnd_t               job_opnd_r;
  ts_t                     job_t;
  ts_t                     job_e;
  ts_t                     job_r;

  // Harness monitors
  logic                    after_step_r;
  logic                    granted_after_step_r;
  logic      [        1:0] rises_since_arm_r;
  logic      [   NS_W-1:0] armed_target_r;
  logic                    sync_prev_r;
  logic                    step_prev_r;
  logic                    seen_step_r;
  logic      [        1:0] req_wait_r;
  logic      [   TS_W-1:0] hit_distance;
  logic      [   NS_W-1:0] time_since_target;

  odc_sync_chan #(
      .JOB    (JOB_SYNC0),
      .FINE_EN(FINE_EN),
      .WIDTH_W(WIDTH_W)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (time_r),
      .i_step       (step_r),
      .i_load       (i_load),
      .i_load_target(time_r.ns + NS_W'(i_load_ahead)),
      .i_load_adv   (1'b0),
      .i_stop       (i_stop),
      .i_stop_keep_check(i_stop_keep),
      .i_auto_adv   (mode_r != 2'd1),
      .i_single     (mode_r == 2'd1),
      .i_ack_mode   (mode_r == 2'd2),
      .i_ack        (i_ack),
      .i_incr       (cycle_r),
      .i_width      (width_r),
      .o_req        (req),
      .i_gnt        (i_gnt & req & ~job_busy_r),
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
      cycle_r <= 32'(8 + GUARD_NS) + 32'(i_width_extra) + 32'(i_cycle_extra);
      width_r <= WIDTH_W'(8) + WIDTH_W'(i_width_extra);
    end
  end

  // Sequencer stand-in: results one, two and three clocks after the grant
  assign job_t = job_opnd_r.mode[0] ? job_opnd_r.a : job_opnd_r.a + job_opnd_r.b;
  assign job_e = job_t + job_opnd_r.c;
  assign job_r = job_t - job_opnd_r.d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_busy_r <= 1'b0;
      job_age_r  <= '0;
    end else if (i_gnt && req && !job_busy_r) begin
      job_busy_r <= 1'b1;
      job_age_r  <= '0;
      job_opnd_r <= opnd;
    end else if (job_busy_r) begin
      job_age_r <= job_age_r + 3'd1;
      if (job_age_r == 3'd2) job_busy_r <= 1'b0;
    end
  end

  always_comb begin
    res = '0;
    if (job_busy_r) begin
      res.valid = 1'b1;
      res.job   = JOB_SYNC0;
      res.sel   = 2'(job_age_r);
      res.last  = (job_age_r == 3'd2);
      case (job_age_r)
        3'd0:    res.value = job_t;
        3'd1:    res.value = job_e;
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

  // Track steps and the first check granted after them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_step_r         <= 1'b0;
      granted_after_step_r <= 1'b0;
    end else begin
      if (i_gnt && req && !job_busy_r) granted_after_step_r <= after_step_r && !step_r;
      if (res.valid && res.last && granted_after_step_r && !step_r) begin
        after_step_r         <= 1'b0;
        granted_after_step_r <= 1'b0;
      end
      if (step_r) begin
        after_step_r         <= 1'b1;
        granted_after_step_r <= 1'b0;
      end
    end
  end

  // Count output rises for each armed target
  always_ff @(posedge i_clk) begin
    sync_prev_r <= sync;
    if (!i_rst_n) begin
      rises_since_arm_r <= '0;
    end else if ((u_dut.tgt_r != 3'd4) && (u_dut.tgt_nxt == 3'd4)) begin
      rises_since_arm_r <= '0;
      armed_target_r    <= target;
    end else if (sync && !sync_prev_r && (rises_since_arm_r != 2'd3)) begin
      rises_since_arm_r <= rises_since_arm_r + 2'd1;
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      // Nothing fires in the clock of a step, and no stale compare fires after it
      if (step_r) assert (!u_dut.rise_hit && !u_dut.fall_hit);
      if (after_step_r) assert (!u_dut.rise_hit);
      if (step_prev_r) assert (!sync && (fine == 4'h0));

      // One pulse per armed target
      assert (rises_since_arm_r <= 2'd1);
      if (u_dut.rise_hit) assert (u_dut.tgt_r == 3'd4);

      // Without fine codes the rise is at the first clock with time >= target
      if (!FINE_EN && (u_dut.tgt_r == 3'd4) && !u_dut.fall_armed_r && !step_r && !i_stop &&
          !i_stop_keep) begin
        assert (u_dut.rise_hit == !time_since_target[NS_W-1]);
      end

      // With fine codes the hit opens 16 steps early and the position fits
      if (FINE_EN && u_dut.rise_hit) begin
        assert ((hit_distance >= TS_W'(479)) && (hit_distance < TS_W'(960)));
      end

      // Reach a pulse, a step in a pulse and a re-armed target after a step
      cover (sync && !sync_prev_r);
      cover (step_r && sync_prev_r);
      cover (u_dut.rise_hit && seen_step_r);

      // Codes only with fine placement
      if (!FINE_EN) assert (fine == 4'h0);
    end
  end

  // Distance of the armed target at a hit, floor of 2^-8 ns
  assign hit_distance = {armed_target_r, 8'h00} - {time_r.ns, time_r.frac[31:24]}
                      - TS_W'(|time_r.frac[23:0]);

  assign time_since_target = time_r.ns - armed_target_r;

  // An armed target stays inside the compare window
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n && (u_dut.tgt_r == 3'd4) && !step_r) begin
      assert ((armed_target_r - time_r.ns < NS_W'(WIN_NS)) ||
              (time_r.ns - armed_target_r < NS_W'(WIN_NS)));
    end
  end

  // The sequencer grants within two clocks, so the reduced guard covers the check
  always_ff @(posedge i_clk) begin
    step_prev_r <= step_r & i_rst_n;
    seen_step_r <= i_rst_n & (seen_step_r | (step_r & running));
    if (!i_rst_n || !req || (i_gnt && !job_busy_r)) begin
      req_wait_r <= '0;
    end else if (req_wait_r != 2'd3) begin
      req_wait_r <= req_wait_r + 2'd1;
    end
  end

  always_comb begin
    if (req && !job_busy_r && (req_wait_r == 2'd1)) assume (i_gnt);
  end

endmodule
