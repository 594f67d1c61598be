// Time pair proof harness

module fv_ptp_pair
  import odc_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_host_arm,
    input logic      i_host_mode,
    input pair_arm_t i_dg_arm,
    input logic      i_keep,
    input logic      i_pair_dg,
    input systime_t  i_sys_time,
    input systime_t  i_ptp_time,
    input logic      i_sys_step,
    input logic      i_ptp_step,
    input logic      i_sync0_rise
);

  // Datagram arm on its way, with the side the oracle gives it at its act clock
  typedef struct packed {
    logic       valid;
    logic       keep;
    pair_mode_e mode;
  } dg_slot_t;

  // Outputs of one pair unit
  typedef struct packed {
    logic armed;
    logic valid;
    logic stale;
    logic mode;
    logic trigger;
    logic taken;
    ts_t  sys;
    ts_t  ptp;
    logic irq;
  } pair_out_t;

  logic                           init_r = 1'b1;
  pair_out_t                      out_a;
  pair_out_t                      out_b;
  pair_arm_t                      dg_arm_b;
  dg_slot_t   [PAIR_DG_DELAY-1:0] line_r;
  dg_slot_t                       dg_act;

  // Acceptance as the harness decodes it
  logic                           host_accept;
  logic                           dg_accept;
  logic                           accept;
  pair_mode_e                     accept_mode;
  logic                           accept_r;
  pair_mode_e                     accept_mode_r;
  logic                           rise_r;
  logic                           step_r;
  logic                           open_r;
  logic                           dg_accept_r;
  logic                           ignored_r;
  pair_out_t                      out_prev_r;

  // Unit under proof, and a twin that never sees an arm of the side that does not own the pair
  odc_ptp_pair u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_host_arm  (i_host_arm),
      .i_host_mode (i_host_mode),
      .i_dg_arm    (i_dg_arm),
      .i_pair_dg   (i_pair_dg),
      .i_sys_time  (i_sys_time),
      .i_ptp_time  (i_ptp_time),
      .i_sys_step  (i_sys_step),
      .i_ptp_step  (i_ptp_step),
      .i_sync0_rise(i_sync0_rise),
      .o_armed     (out_a.armed),
      .o_valid     (out_a.valid),
      .o_stale     (out_a.stale),
      .o_mode      (out_a.mode),
      .o_trigger   (out_a.trigger),
      .o_taken     (out_a.taken),
      .o_sys       (out_a.sys),
      .o_ptp       (out_a.ptp),
      .o_irq_pair  (out_a.irq)
  );

  assign dg_arm_b = '{valid: i_dg_arm.valid & i_keep, mode: i_dg_arm.mode};

  odc_ptp_pair u_twin (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_host_arm  (i_host_arm & ~i_pair_dg),
      .i_host_mode (i_host_mode),
      .i_dg_arm    (dg_arm_b),
      .i_pair_dg   (i_pair_dg),
      .i_sys_time  (i_sys_time),
      .i_ptp_time  (i_ptp_time),
      .i_sys_step  (i_sys_step),
      .i_ptp_step  (i_ptp_step),
      .i_sync0_rise(i_sync0_rise),
      .o_armed     (out_b.armed),
      .o_valid     (out_b.valid),
      .o_stale     (out_b.stale),
      .o_mode      (out_b.mode),
      .o_trigger   (out_b.trigger),
      .o_taken     (out_b.taken),
      .o_sys       (out_b.sys),
      .o_ptp       (out_b.ptp),
      .o_irq_pair  (out_b.irq)
  );

  // Start in reset
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Delay every datagram arm by its own line, and let the oracle keep exactly
  // the arms that find the datagram side owning the pair when they act
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else begin
      line_r <= {line_r[PAIR_DG_DELAY-2:0], dg_slot_t'({i_dg_arm.valid, i_keep, i_dg_arm.mode})};
    end
  end

  assign dg_act = line_r[PAIR_DG_DELAY-1];

  always_comb begin
    if (i_rst_n && dg_act.valid) assume (dg_act.keep == i_pair_dg);
  end

  // Decode the accepted arm of each clock
  assign host_accept = i_host_arm & ~i_pair_dg;
  assign dg_accept = dg_act.valid & i_pair_dg;
  assign accept = host_accept | dg_accept;
  assign accept_mode = host_accept ? pair_mode_e'(i_host_mode) : dg_act.mode;

  // Keep the clock before, and the accepted arm that waits for its pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r      <= 1'b0;
      accept_mode_r <= PAIR_NOW;
      rise_r        <= 1'b0;
      step_r        <= 1'b0;
      open_r        <= 1'b0;
      dg_accept_r   <= 1'b0;
      ignored_r     <= 1'b0;
      out_prev_r    <= '0;
    end else begin
      accept_r      <= accept;
      accept_mode_r <= accept_mode;
      rise_r        <= i_sync0_rise;
      step_r        <= i_sys_step | i_ptp_step;
      out_prev_r    <= out_a;
      dg_accept_r   <= dg_accept;
      ignored_r     <= (i_host_arm && i_pair_dg) || (dg_act.valid && !i_pair_dg);
      if (accept_r) begin
        open_r <= accept_mode_r == PAIR_SYNC0 && !out_a.irq;
      end else if (out_a.irq) begin
        open_r <= 1'b0;
      end
    end
  end

  // Properties, each checked in the clock after the one it speaks of, where
  // IRQ_PAIR marks the capture of the clock before
  always_comb begin
    if (!init_r && i_rst_n) begin
      // A capture belongs to an arm of its own clock or to one still open
      a_capture_has_arm : assert (!out_a.irq || accept_r || open_r);

      // A NOW arm takes its pair at once, a SYNC0 arm at the first rise after it
      a_now_takes : assert (!(accept_r && accept_mode_r == PAIR_NOW) || out_a.irq);
      a_sync0_waits : assert (!(accept_r && accept_mode_r == PAIR_SYNC0) || !out_a.irq);
      a_rise_takes : assert (!(open_r && rise_r && !accept_r) || out_a.irq);

      // ARMED in the clock before is exactly an open arm, and ARMED and VALID
      // exclude each other
      a_armed_open : assert (out_prev_r.armed == open_r);
      a_armed_valid_exclusive : assert (!(out_a.armed && out_a.valid));

      // STALE only on a held pair, and only after a strobe that found it held
      a_stale_only_valid : assert (!out_a.stale || out_a.valid);
      a_stale_after_strobe :
      assert (!(out_a.stale && !out_prev_r.stale) || (step_r && out_prev_r.valid && !accept_r));

      // An arm of the side that does not own the pair changes nothing
      a_owner_only :
      assert (out_a.armed == out_b.armed && out_a.valid == out_b.valid
          && out_a.stale == out_b.stale && out_a.mode == out_b.mode
          && out_a.trigger == out_b.trigger && out_a.irq == out_b.irq
          && out_a.taken == out_b.taken
          && (!out_a.taken || (out_a.sys == out_b.sys && out_a.ptp == out_b.ptp)));
    end
  end

  // A datagram arm acts exactly PAIR_DG_DELAY clocks after its strobe: the
  // mode of every accepted arm, from either side, shows one clock later
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_dg_delay : assert (out_a.mode == (accept_r ? accept_mode_r : out_prev_r.mode));
    end
  end

  // Relate the delay lines to the harness, so that induction closes
  always_comb begin
    if (!init_r) begin
      for (int d = 0; d < PAIR_DG_DELAY; d++) begin
        assert (u_dut.dg_line_r[d].valid == line_r[d].valid);
        assert (u_dut.dg_line_r[d].mode == line_r[d].mode);
        assert (u_twin.dg_line_r[d].valid == (line_r[d].valid && line_r[d].keep));
        assert (u_twin.dg_line_r[d].mode == line_r[d].mode);
      end
    end
  end

  // Reach each kind of capture, a stale pair and an ignored arm
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (dg_accept_r && out_a.irq);
      cover (dg_accept_r && out_a.armed);
      cover (ignored_r && out_prev_r.armed && out_a.armed);
      cover (ignored_r && out_prev_r.valid && out_a.valid);
      cover (out_a.irq && out_prev_r.armed && accept_r == 1'b0);
      cover (out_a.irq && accept_r && dg_act.valid == 1'b0 && out_prev_r.armed);
      cover (out_a.stale);
      cover (accept_r && out_prev_r.valid && out_a.armed);
    end
  end

endmodule
