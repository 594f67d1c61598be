// Otley-DC time pair

module odc_ptp_pair
  import odc_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_host_arm,
    input  logic      i_host_mode,
    input  pair_arm_t i_dg_arm,
    input  logic      i_pair_dg,
    input  systime_t  i_sys_time,
    input  systime_t  i_ptp_time,
    input  logic      i_sys_step,
    input  logic      i_ptp_step,
    input  logic      i_sync0_rise,
    output logic      o_armed,
    output logic      o_valid,
    output logic      o_stale,
    output logic      o_mode,
    output logic      o_trigger,
    output logic      o_taken,
    output ts_t       o_sys,
    output ts_t       o_ptp,
    output logic      o_irq_pair
);

  // Datagram arm delay line
  pair_arm_t  [PAIR_DG_DELAY-1:0] dg_line_r;
  pair_arm_t                      dg_act;

  // Arm and capture
  logic                           host_accept;
  logic                           dg_accept;
  logic                           arm;
  pair_mode_e                     arm_mode;
  logic                           capture_now;
  logic                           capture_edge;
  logic                           capture;
  logic                           step_seen;

  // Status and pair
  logic                           armed_r;
  logic                           valid_r;
  logic                           stale_r;
  pair_mode_e                     mode_r;
  logic                           trigger_r;
  logic                           irq_r;
  logic                           taken_r;
  ts_t                            sys_r;
  ts_t                            ptp_r;

  // Delay datagram arms, one by one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dg_line_r <= '0;
    end else begin
      dg_line_r <= {dg_line_r[PAIR_DG_DELAY-2:0], i_dg_arm};
    end
  end

  assign dg_act = dg_line_r[PAIR_DG_DELAY-1];

  // Accept the arm of the owner only
  // The host and a delayed datagram arm may act in one clock. PAIR_DG passes
  // exactly one of them, so they never merge.
  assign host_accept = i_host_arm & ~i_pair_dg;
  assign dg_accept = dg_act.valid & i_pair_dg;
  assign arm = host_accept | dg_accept;
  assign arm_mode = host_accept ? pair_mode_e'(i_host_mode) : dg_act.mode;

  // Take the pair now, or at the first SYNC0 rise after the arm
  // An arm in the clock of a rise replaces the armed mode before the rise is
  // seen, so the rise waits for the next one.
  assign capture_now = arm & (arm_mode == PAIR_NOW);
  assign capture_edge = armed_r & i_sync0_rise & ~arm;
  assign capture = capture_now | capture_edge;

  // Mark a held pair stale at a landed step of either domain
  assign step_seen = (i_sys_step | i_ptp_step) & valid_r;

  // Update the status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= 1'b0;
      valid_r   <= 1'b0;
      stale_r   <= 1'b0;
      mode_r    <= PAIR_NOW;
      trigger_r <= 1'b0;
      irq_r     <= 1'b0;
      taken_r   <= 1'b0;
    end else begin
      irq_r <= capture;
      if (capture) begin
        taken_r <= 1'b1;
      end
      if (arm) begin
        armed_r <= arm_mode == PAIR_SYNC0;
        valid_r <= arm_mode == PAIR_NOW;
        stale_r <= 1'b0;
        mode_r  <= arm_mode;
      end else begin
        if (capture_edge) begin
          armed_r <= 1'b0;
          valid_r <= 1'b1;
        end
        if (step_seen) begin
          stale_r <= 1'b1;
        end
      end
      if (capture) begin
        trigger_r <= capture_edge;
      end
    end
  end

  // Capture both times of the clock
  // Keep the pair without reset, as it reads zero until the first capture
  // sets o_taken. A reset would add a gate to each of its 144 bits.
  always_ff @(posedge i_clk) begin
    if (capture) begin
      sys_r <= {i_sys_time.ns, i_sys_time.frac[FRAC_W-1-:TS_FRAC_W]};
      ptp_r <= {i_ptp_time.ns, i_ptp_time.frac[FRAC_W-1-:TS_FRAC_W]};
    end
  end

  assign o_armed = armed_r;
  assign o_valid = valid_r;
  assign o_stale = stale_r;
  assign o_mode = mode_r;
  assign o_trigger = trigger_r;
  assign o_taken = taken_r;
  assign o_sys = sys_r;
  assign o_ptp = ptp_r;
  assign o_irq_pair = irq_r;

  // Only the top bits of the fraction are kept
  logic unused_frac;

  assign unused_frac = ^{i_sys_time.frac[FRAC_W-TS_FRAC_W-1:0], i_ptp_time.frac[FRAC_W-TS_FRAC_W-1:0]};

`ifndef SYNTHESIS
  // verilator coverage_off
  // Track the accepted arm that still waits for its pair, and the arms and
  // strobes of the clock before, in place of $past
  logic      sva_pending_r;
  logic      sva_taken_r;
  logic      sva_arm_r;
  logic      sva_step_r;
  logic      sva_stale_r;
  pair_arm_t sva_dg_line_r [PAIR_DG_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_pending_r <= 1'b0;
      sva_taken_r   <= 1'b0;
      sva_arm_r     <= 1'b0;
      sva_step_r    <= 1'b0;
      sva_stale_r   <= 1'b0;
      for (int d = 0; d < PAIR_DG_DELAY; d++) sva_dg_line_r[d] <= '0;
    end else begin
      sva_pending_r    <= arm ? 1'b1 : sva_pending_r & ~capture;
      sva_taken_r      <= capture | (sva_taken_r & ~arm);
      sva_arm_r        <= arm;
      sva_step_r       <= step_seen;
      sva_stale_r      <= stale_r;
      sva_dg_line_r[0] <= i_dg_arm;
      for (int d = 1; d < PAIR_DG_DELAY; d++) sva_dg_line_r[d] <= sva_dg_line_r[d-1];
    end
  end

  // Every capture belongs to an accepted arm that has not had one yet
  a_capture_has_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture |-> arm || (sva_pending_r && !sva_taken_r));

  a_one_capture_per_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture && !arm |-> !sva_taken_r);

  // A NOW arm takes its pair at once, a SYNC0 arm at its first rise
  a_now_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm && arm_mode == PAIR_NOW |-> capture);

  a_rise_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    armed_r && i_sync0_rise && !arm |-> capture);

  a_armed_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    armed_r |-> sva_pending_r && !sva_taken_r);

  a_armed_valid_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(armed_r && valid_r));

  // STALE only on a held pair, and only after a strobe
  a_stale_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r |-> valid_r);

  a_stale_after_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stale_r && !sva_stale_r |-> sva_step_r && !sva_arm_r);

  // The side that does not own the pair is never accepted
  a_owner_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arm |-> (i_pair_dg ? dg_act.valid : i_host_arm));

  // A datagram arm acts exactly PAIR_DG_DELAY clocks after its strobe
  a_dg_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dg_act.valid == sva_dg_line_r[PAIR_DG_DELAY-1].valid
      && (!dg_act.valid || dg_act.mode == sva_dg_line_r[PAIR_DG_DELAY-1].mode));

  a_dg_acts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dg_accept |-> arm && arm_mode == dg_act.mode);

  a_valid_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> taken_r);

  a_irq_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_pair |-> valid_r);
  // verilator coverage_on
`endif

endmodule
