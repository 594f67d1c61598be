// Otley-DC lock and holdover monitor

module odc_monitor
  import odc_pkg::*;
#(
    parameter bit HOLDOVER_EN = 1'b1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  reg_req_t           i_reg_req,
    output reg_rsp_t           o_reg_rsp,
    input  ctrl_t              i_ctrl,
    input  logic               i_step,
    input  logic               i_tdiff_valid,
    input  logic        [31:0] i_tdiff,
    output servo_cmd_t         o_servo_cmd,
    input  servo_stat_t        i_servo_stat,
    output logic               o_irq_lock,
    output logic               o_irq_phase_alarm,
    output logic               o_irq_freq_alarm,
    output logic               o_irq_ref_lost
);

  localparam int WORD_W = 32;
  localparam int DIFF_W = 32;
  localparam int LOCK_W = 16;
  localparam int COUNT_W = LOCK_COUNT_W;
  localparam int TIMER_W = 24;
  localparam int GROUP_W = 9;
  localparam int NS_LOW = TS_FRAC_W;

  localparam logic [CLAMP_W-1:0] CLAMP_MAX = CLAMP_W'(TRIM_CLAMP_MAX);
  localparam logic [TIMER_W-1:0] INTERVAL_MIN = TIMER_W'(FREERUN_MIN);

  // Reset values
  localparam logic [WORD_W-1:0] GAIN_RESET = 32'h0208_0409;
  localparam logic [SERVO_W-1:0] SLEW_ACQ_RESET = SERVO_W'(161_000);
  localparam logic [SERVO_W-1:0] SLEW_TRACK_RESET = SERVO_W'(8_000);
  localparam logic [LOCK_W-1:NS_LOW] LOCK_THRESH_RESET = (LOCK_W - NS_LOW)'(2);
  localparam logic [TIMER_W-1:NS_LOW] UNLOCK_THRESH_RESET = (TIMER_W - NS_LOW)'(100);
  localparam logic [COUNT_W-1:0] LOCK_COUNT_RESET = COUNT_W'(16);
  localparam logic [TIMER_W-1:0] REF_TIMEOUT_RESET = TIMER_W'(32'h0010_0000);
  localparam logic [TIMER_W-1:0] INTERVAL_RESET = TIMER_W'(16_667);

  // Register groups
  localparam logic [GROUP_W-1:0] GRP_STATUS = REG_SERVO_STATUS[11:3];
  localparam logic [GROUP_W-1:0] GRP_GAIN = REG_SERVO_GAIN[11:3];
  localparam logic [GROUP_W-1:0] GRP_SLEW = REG_SLEW_ACQ[11:3];
  localparam logic [GROUP_W-1:0] GRP_THRESH = REG_LOCK_THRESH[11:3];
  localparam logic [GROUP_W-1:0] GRP_COUNT = REG_LOCK_COUNT[11:3];
  localparam logic [GROUP_W-1:0] GRP_INTERVAL = REG_FREERUN_INTERVAL[11:3];
  localparam logic [GROUP_W-1:0] GRP_FREQ = REG_FREQ_ALARM[11:3];

  // SERVO_STATUS bits
  localparam int ST_STATE = 0;
  localparam int ST_PHASE = 4;
  localparam int ST_FREQ = 5;
  localparam int ST_REF_LOST = 6;
  localparam int ST_DROPPED = 7;

  typedef enum logic [1:0] {
    FREE_RUN = 2'd0,
    ACQUIRE  = 2'd1,
    TRACK    = 2'd2,
    HOLDOVER = 2'd3
  } state_e;

  // Shift counts of SERVO_GAIN, one per byte
  localparam int GAINS = 4;

  typedef enum logic [1:0] {
    GAIN_ACQ_P,
    GAIN_ACQ_I,
    GAIN_TRACK_P,
    GAIN_TRACK_I
  } gain_e;

  // Registers
  logic signed [     SERVO_W-1:0] host_trim_r;
  logic        [      GAIN_W-1:0] gain_r             [GAINS];
  logic        [     CLAMP_W-1:0] clamp_r;
  logic        [     SERVO_W-1:0] slew_acq_r;
  logic        [     SERVO_W-1:0] slew_track_r;
  logic        [ LOCK_W-1:NS_LOW] lock_thresh_r;
  logic        [TIMER_W-1:NS_LOW] unlock_thresh_r;
  logic        [     COUNT_W-1:0] lock_count_r;
  logic        [     TIMER_W-1:0] ref_timeout_r;
  logic        [     TIMER_W-1:0] interval_r;
  logic        [ DIFF_W-1:NS_LOW] phase_alarm_r;
  logic        [     CLAMP_W-1:0] freq_alarm_r;

  // Register path
  logic        [     GROUP_W-1:0] group;
  logic                           host_write;
  logic        [      WORD_W-1:0] write_low;
  logic        [      WORD_W-1:0] write_high;
  logic        [      WORD_W-1:0] mask_low;
  logic        [      WORD_W-1:0] mask_high;
  logic        [      WORD_W-1:0] status_rdata;
  logic        [    2*WORD_W-1:0] reg_rdata;
  logic                           reg_hit;
  logic        [      WORD_W-1:0] status_clear;

  // Difference and its one's-complement magnitude
  logic                           diff_valid_r;
  logic                           diff_neg;
  logic        [      DIFF_W-1:0] diff_ones;
  logic        [     TIMER_W-1:0] state_limit;
  logic                           beyond_limit;
  logic                           trim_neg;
  logic        [     SERVO_W-1:0] trim_ones;

  // Monitor state
  state_e                         state_r;
  state_e                         state_nxt;
  logic        [     COUNT_W-1:0] next_count_r;
  logic        [     COUNT_W-1:0] next_count_nxt;
  logic        [     TIMER_W-1:0] clocks_r;
  logic        [     TIMER_W-1:0] clocks_nxt;
  logic                           preset_pending_r;
  logic                           preset_pending_nxt;
  logic                           phase_r;
  logic                           freq_r;
  logic                           ref_lost_r;
  logic                           dropped_r;

  // Decision
  logic                           ctrl_off;
  logic                           busy;
  logic                           within_lock;
  logic                           beyond_unlock;
  logic                           phase_over;
  logic                           freq_over;
  logic                           lock_reached;
  logic                           timer_expired;
  logic                           move_due;
  logic                           rule_step;
  logic                           step_q_r;
  logic                           stale;
  logic                           rule_diff;
  logic                           rule_lost;
  logic                           do_update;
  logic                           do_move;
  logic                           flush;
  logic                           dropped;
  logic                           enter_free;
  logic                           in_holdover;
  logic        [     CLAMP_W-1:0] clamp_in_force;
  logic        [     TIMER_W-1:0] ref_reload;
  logic        [     TIMER_W-1:0] interval_reload;
  logic                           cmd_valid_r;
  logic                           cmd_move_r;
  logic                           cmd_move_nxt;
  logic                           cmd_preset_r;
  logic                           cmd_track_r;
  logic                           cmd_track_nxt;
  logic                           cmd_flush_r;
  logic                           irq_lock_r;
  logic                           irq_phase_r;
  logic                           irq_freq_r;
  logic                           irq_ref_lost_r;

  // Decode host writes by byte lane
  assign group = i_reg_req.addr[11:3];
  assign host_write = i_reg_req.wr & ~i_reg_req.dg;
  assign write_low = i_reg_req.wdata[WORD_W-1:0];
  assign write_high = i_reg_req.wdata[2*WORD_W-1:WORD_W];

  for (genvar b = 0; b < WORD_W / 8; b++) begin : g_masks
    assign mask_low[8*b+:8]  = {8{i_reg_req.wstrb[b]}};
    assign mask_high[8*b+:8] = {8{i_reg_req.wstrb[WORD_W/8+b]}};
  end

  function automatic logic [WORD_W-1:0] merge(
      input logic [WORD_W-1:0] old, input logic [WORD_W-1:0] data, input logic [WORD_W-1:0] mask);
    merge = (old & ~mask) | (data & mask);
  endfunction

  // Test ones + carry > limit, from the carry out of ones + ~limit + carry
  function automatic logic exceeds(input logic [DIFF_W-1:0] ones, input logic [DIFF_W-1:0] limit,
                                   input logic carry);
    logic [DIFF_W:0] sum;
    sum = {1'b0, ones} + {1'b0, ~limit} + (DIFF_W + 1)'(carry);
    exceeds = sum[DIFF_W];
  endfunction

  // Merge a write into the trim and gains, which the command operand reads ahead
  logic signed [SERVO_W-1:0] host_trim_nxt;
  logic        [ GAIN_W-1:0] gain_nxt      [GAINS];

  always_comb begin
    host_trim_nxt = host_trim_r;
    gain_nxt      = gain_r;
    if (host_write && group == GRP_STATUS) begin
      host_trim_nxt = SERVO_W'(merge(WORD_W'(host_trim_r), write_high, mask_high));
    end
    if (host_write && group == GRP_GAIN) begin
      for (int g = 0; g < GAINS; g++) begin
        if (i_reg_req.wstrb[g]) begin
          gain_nxt[g] = write_low[8*g+:GAIN_W];
        end
      end
    end
  end

  // Write the configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_trim_r <= '0;
      for (int g = 0; g < GAINS; g++) begin
        gain_r[g] <= GAIN_RESET[8*g+:GAIN_W];
      end
      clamp_r         <= CLAMP_MAX;
      slew_acq_r      <= SLEW_ACQ_RESET;
      slew_track_r    <= SLEW_TRACK_RESET;
      lock_thresh_r   <= LOCK_THRESH_RESET;
      unlock_thresh_r <= UNLOCK_THRESH_RESET;
      lock_count_r    <= LOCK_COUNT_RESET;
      ref_timeout_r   <= REF_TIMEOUT_RESET;
      interval_r      <= INTERVAL_RESET;
      phase_alarm_r   <= '1;
      freq_alarm_r    <= CLAMP_MAX;
    end else if (host_write) begin
      case (group)
        GRP_STATUS: host_trim_r <= host_trim_nxt;
        GRP_GAIN: begin
          gain_r  <= gain_nxt;
          clamp_r <= CLAMP_W'(merge(WORD_W'(clamp_r), write_high, mask_high));
        end
        GRP_SLEW: begin
          slew_acq_r   <= SERVO_W'(merge(WORD_W'(slew_acq_r), write_low, mask_low));
          slew_track_r <= SERVO_W'(merge(WORD_W'(slew_track_r), write_high, mask_high));
        end
        GRP_THRESH: begin
          lock_thresh_r   <= (write_low[LOCK_W-1:NS_LOW] & mask_low[LOCK_W-1:NS_LOW])
              | (lock_thresh_r & ~mask_low[LOCK_W-1:NS_LOW]);
          unlock_thresh_r <= (write_high[TIMER_W-1:NS_LOW] & mask_high[TIMER_W-1:NS_LOW])
              | (unlock_thresh_r & ~mask_high[TIMER_W-1:NS_LOW]);
        end
        GRP_COUNT: begin
          lock_count_r  <= COUNT_W'(merge(WORD_W'(lock_count_r), write_low, mask_low));
          ref_timeout_r <= TIMER_W'(merge(WORD_W'(ref_timeout_r), write_high, mask_high));
        end
        GRP_INTERVAL: begin
          interval_r <= TIMER_W'(merge(WORD_W'(interval_r), write_low, mask_low));
          phase_alarm_r <= (write_high[DIFF_W-1:NS_LOW] & mask_high[DIFF_W-1:NS_LOW])
              | (phase_alarm_r & ~mask_high[DIFF_W-1:NS_LOW]);
        end
        GRP_FREQ: begin
          freq_alarm_r <= CLAMP_W'(merge(WORD_W'(freq_alarm_r), write_low, mask_low));
        end
        default: ;
      endcase
    end
  end

  // Clear sticky bits, write one to clear
  assign status_clear = (host_write && group == GRP_STATUS) ? (write_low & mask_low) : '0;

  // Answer reads for the 8-byte group
  always_comb begin
    status_rdata = '0;
    status_rdata[ST_STATE+:$bits(state_e)] = state_r;
    status_rdata[ST_PHASE] = phase_r;
    status_rdata[ST_FREQ] = freq_r;
    status_rdata[ST_REF_LOST] = ref_lost_r;
    status_rdata[ST_DROPPED] = dropped_r;
  end

  always_comb begin
    reg_hit   = 1'b1;
    reg_rdata = '0;
    case (group)
      GRP_STATUS:   reg_rdata = {WORD_W'(host_trim_r), status_rdata};
      GRP_GAIN: begin
        reg_rdata[2*WORD_W-1:WORD_W] = WORD_W'(clamp_r);
        for (int g = 0; g < GAINS; g++) begin
          reg_rdata[8*g+:GAIN_W] = gain_r[g];
        end
      end
      GRP_SLEW:     reg_rdata = {WORD_W'(slew_track_r), WORD_W'(slew_acq_r)};
      GRP_THRESH: begin
        reg_rdata[WORD_W+:TIMER_W] = {unlock_thresh_r, NS_LOW'(0)};
        reg_rdata[0+:LOCK_W]       = {lock_thresh_r, NS_LOW'(0)};
      end
      GRP_COUNT:    reg_rdata = {WORD_W'(ref_timeout_r), WORD_W'(lock_count_r)};
      GRP_INTERVAL: reg_rdata = {phase_alarm_r, {NS_LOW{1'b1}}, WORD_W'(interval_r)};
      GRP_FREQ: begin
        reg_hit   = ~i_reg_req.addr[2];
        reg_rdata = {{WORD_W{1'b0}}, WORD_W'(freq_alarm_r)};
      end
      default:      reg_hit = 1'b0;
    endcase
  end

  assign o_reg_rsp.hit   = reg_hit;
  assign o_reg_rsp.rdata = reg_rdata;

  // Note the difference and a step for the decision clock
  // The datagram engine holds the difference for four clocks after its valid,
  // so the compares and the servo read it there and the monitor keeps no copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
      step_q_r     <= 1'b0;
    end else begin
      diff_valid_r <= i_tdiff_valid;
      step_q_r     <= i_step;
    end
  end

  // Compare the magnitude |e| = diff_ones + diff_neg with the limits
  // The sign enters as the carry of each compare, so no negation is needed.
  // Only the limit of the state in force decides, so acquire and track share
  // one compare. Acquire tests |e| > LOCK_THRESH - 1, and a zero threshold
  // never locks.
  assign diff_neg = i_tdiff[DIFF_W-1];
  assign diff_ones = i_tdiff ^ {DIFF_W{diff_neg}};
  assign state_limit = (state_r == TRACK) ? {unlock_thresh_r, NS_LOW'(0)}
                                          : TIMER_W'({lock_thresh_r - 1'b1, {NS_LOW{1'b1}}});
  assign beyond_limit = (diff_ones[DIFF_W-1:TIMER_W] != '0) || exceeds(
      {{(DIFF_W - TIMER_W) {1'b0}}, diff_ones[TIMER_W-1:0]},
      {{(DIFF_W - TIMER_W) {1'b0}}, state_limit},
      diff_neg
  );
  assign within_lock = (lock_thresh_r != '0) && !beyond_limit;
  assign beyond_unlock = beyond_limit;
  assign phase_over = exceeds(diff_ones, {phase_alarm_r, {NS_LOW{1'b1}}}, diff_neg);

  // Compare the trim of an update with the frequency alarm the same way
  assign trim_neg = i_servo_stat.trim[SERVO_W-1];
  assign trim_ones = i_servo_stat.trim ^ {SERVO_W{trim_neg}};
  assign freq_over = exceeds(DIFF_W'(trim_ones), DIFF_W'(freq_alarm_r), trim_neg);
  assign lock_reached = next_count_r >= lock_count_r;

  // Clamp and reload values in force
  assign clamp_in_force = (clamp_r > CLAMP_MAX) ? CLAMP_MAX : clamp_r;
  assign ref_reload = (ref_timeout_r == '0) ? TIMER_W'(1) : ref_timeout_r;
  assign interval_reload = (interval_r < INTERVAL_MIN) ? INTERVAL_MIN : interval_r;

  // Pick the rule of this decision clock
  assign in_holdover = HOLDOVER_EN && (state_r == HOLDOVER);
  assign ctrl_off = ~i_ctrl.servo_en | i_ctrl.reference;
  assign busy = i_servo_stat.busy;
  assign timer_expired = (clocks_r[TIMER_W-1:1] == '0);
  assign move_due = timer_expired;

  assign rule_step = ~ctrl_off & i_step;

  // Treat a difference as stale when a step met it in its own clock or the next
  assign stale = i_step | step_q_r;
  assign rule_diff = ~ctrl_off & ~stale & diff_valid_r & ~busy;
  assign rule_lost = ~ctrl_off & ~i_step & ~rule_diff & timer_expired
      & ((state_r == ACQUIRE) | (state_r == TRACK));

  // Step the state
  always_comb begin
    state_nxt          = state_r;
    next_count_nxt     = next_count_r;
    preset_pending_nxt = preset_pending_r;
    if (ctrl_off) begin
      state_nxt = FREE_RUN;
    end else if (rule_step) begin
      state_nxt      = ACQUIRE;
      next_count_nxt = COUNT_W'(1);
      if ((state_r == FREE_RUN) || in_holdover) begin
        preset_pending_nxt = 1'b1;
      end
    end else if (rule_diff) begin
      preset_pending_nxt = 1'b0;
      next_count_nxt     = COUNT_W'(1);
      case (state_r)
        ACQUIRE: begin
          if (within_lock && lock_reached) begin
            state_nxt = TRACK;
          end else if (within_lock) begin
            next_count_nxt = next_count_r + COUNT_W'(1);
          end
        end
        TRACK: begin
          if (beyond_unlock) begin
            state_nxt = ACQUIRE;
          end
        end
        default: state_nxt = ACQUIRE;
      endcase
    end else if (rule_lost) begin
      state_nxt = HOLDOVER_EN ? HOLDOVER : FREE_RUN;
    end
  end

  assign enter_free = (state_nxt == FREE_RUN) && (state_r != FREE_RUN);
  assign flush = rule_step | (state_nxt != state_r);
  assign dropped = (~ctrl_off & diff_valid_r & (stale | busy)) | (flush & busy);
  assign do_update = rule_diff;
  assign do_move = (state_r == FREE_RUN) && (state_nxt == FREE_RUN) && move_due;

  // Count clocks toward a lost reference in acquire and track, and toward the
  // next move in free-run. The two counts never run at once, so they share.
  always_comb begin
    clocks_nxt = clocks_r - TIMER_W'(1);
    if (rule_step || rule_diff) begin
      clocks_nxt = ref_reload;
    end else if (enter_free || do_move) begin
      clocks_nxt = interval_reload;
    end
  end

  // Hold the kind of command until its trim is presented
  assign cmd_move_nxt  = do_update ? 1'b0 : (do_move ? 1'b1 : cmd_move_r);
  assign cmd_track_nxt = do_update & (state_nxt == TRACK);

  // Pick the command operand a clock ahead, from the registers as they will
  // be in its valid clock. The servo's shifter takes its count from this
  // register, so the kind of command and the state no longer select in front
  // of it.
  localparam servo_gains_t ACQ_GAINS_RESET = '{
      unused: '0,
      gain_i: GAIN_RESET[8*GAIN_ACQ_I+:GAIN_W],
      gain_p: GAIN_RESET[8*GAIN_ACQ_P+:GAIN_W]
  };

  servo_operand_t cmd_operand_r;
  servo_operand_t cmd_operand_nxt;

  always_comb begin
    if (cmd_move_nxt) begin
      cmd_operand_nxt.host_trim = host_trim_nxt;
    end else if (cmd_track_nxt) begin
      cmd_operand_nxt.gains = '{
          unused: '0,
          gain_i: gain_nxt[GAIN_TRACK_I],
          gain_p: gain_nxt[GAIN_TRACK_P]
      };
    end else begin
      cmd_operand_nxt.gains = '{
          unused: '0,
          gain_i: gain_nxt[GAIN_ACQ_I],
          gain_p: gain_nxt[GAIN_ACQ_P]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_operand_r.gains <= ACQ_GAINS_RESET;
    end else begin
      cmd_operand_r <= cmd_operand_nxt;
    end
  end

  // Update the control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= FREE_RUN;
      next_count_r     <= COUNT_W'(1);
      clocks_r         <= INTERVAL_RESET;
      preset_pending_r <= 1'b0;
      phase_r          <= 1'b0;
      freq_r           <= 1'b0;
      ref_lost_r       <= 1'b0;
      dropped_r        <= 1'b0;
      cmd_valid_r      <= 1'b0;
      cmd_move_r       <= 1'b0;
      cmd_preset_r     <= 1'b0;
      cmd_track_r      <= 1'b0;
      cmd_flush_r      <= 1'b0;
      irq_lock_r       <= 1'b0;
      irq_phase_r      <= 1'b0;
      irq_freq_r       <= 1'b0;
      irq_ref_lost_r   <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      next_count_r     <= next_count_nxt;
      clocks_r         <= clocks_nxt;
      preset_pending_r <= preset_pending_nxt;
      cmd_valid_r      <= do_update | do_move;
      cmd_move_r       <= cmd_move_nxt;
      cmd_preset_r     <= do_update & (preset_pending_r | (state_r == FREE_RUN) | in_holdover);
      cmd_track_r      <= cmd_track_nxt;
      cmd_flush_r      <= flush;

      // Set sticky bits ahead of a clear in the same clock
      phase_r          <= (phase_r & ~status_clear[ST_PHASE]) | (do_update & phase_over);
      freq_r           <= (freq_r & ~status_clear[ST_FREQ]) | (i_servo_stat.check & freq_over);
      ref_lost_r       <= (ref_lost_r & ~status_clear[ST_REF_LOST]) | rule_lost;
      dropped_r        <= (dropped_r & ~status_clear[ST_DROPPED]) | dropped;

      // Raise one-clock events
      irq_lock_r       <= (state_r == TRACK) != (state_nxt == TRACK);
      irq_phase_r      <= do_update & phase_over;
      irq_freq_r       <= i_servo_stat.check & freq_over;
      irq_ref_lost_r   <= rule_lost;
    end
  end

  // Drive the command from the registers in force in its valid clock
  // The slew limit is picked by a flag of its own, because the state and the
  // kind of command fan out widely and would start the latest path into the
  // servo's slew bounds.
  always_comb begin
    o_servo_cmd.valid   = cmd_valid_r;
    o_servo_cmd.move    = cmd_move_r;
    o_servo_cmd.preset  = cmd_preset_r;
    o_servo_cmd.flush   = cmd_flush_r;
    o_servo_cmd.tdiff   = i_tdiff;
    o_servo_cmd.clamp   = clamp_in_force;
    o_servo_cmd.slew    = cmd_track_r ? slew_track_r : slew_acq_r;
    o_servo_cmd.operand = cmd_operand_r;
  end

  assign o_irq_lock        = irq_lock_r;
  assign o_irq_phase_alarm = irq_phase_r;
  assign o_irq_freq_alarm  = irq_freq_r;
  assign o_irq_ref_lost    = irq_ref_lost_r;

  // Mark inputs without a use
  // Reads have no side effect, and a status write clears only the sticky bits.
  logic unused_inputs;
  assign unused_inputs = ^{i_reg_req.rd, status_clear[WORD_W-1:ST_DROPPED+1],
                           status_clear[ST_PHASE-1:0]};

`ifndef SYNTHESIS
  // verilator coverage_off
  // The difference holds through its decision and the servo's two reads.
  // $stable as a comparison with a copy from the clock before, which each instance
  // keeps (Verilator 5.052 takes $stable in a generate loop from another instance)
  logic [$bits(i_tdiff)-1:0] sva_tdiff_prev_r;

  // Count the three clocks after a valid in place of |=> [* 3]. The count is
  // cleared in reset, as disable iff ends the open attempts.
  logic [1:0] sva_held_left_r;

  always_ff @(posedge i_clk) begin
    sva_tdiff_prev_r <= i_tdiff;
    if (!i_rst_n) begin
      sva_held_left_r <= '0;
    end else if (i_tdiff_valid) begin
      sva_held_left_r <= 2'd3;
    end else if (sva_held_left_r != '0) begin
      sva_held_left_r <= sva_held_left_r - 1'b1;
    end
  end

  a_difference_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_held_left_r != '0 |-> i_tdiff === sva_tdiff_prev_r);

  // Holdover is reached only when built
  if (!HOLDOVER_EN) begin : g_assert_no_holdover
    a_no_holdover :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != HOLDOVER);
  end

  // Decisions as the specification states them (sections Decisions, Missing
  // reference and Free-run moves), modelled from the inputs and the registers
  // in force: the state each decision clock leads to, the lock count, the
  // clock in which the reference is lost and the clock of each free-run move
  logic                   sva_valid_r;
  logic                   sva_diff_q;
  logic                   sva_step_q;
  logic                   sva_ctrl_on;
  logic                   sva_applied;
  logic [     DIFF_W:0]   sva_mag;
  logic                   sva_small;
  logic                   sva_large;
  logic [    COUNT_W:0]   sva_count_r;
  logic [    COUNT_W:0]   sva_lock_count;
  logic                   sva_lock;
  logic [    TIMER_W-1:0] sva_ref_left_r;
  logic                   sva_lost;
  logic [    TIMER_W-1:0] sva_move_left_r;
  logic                   sva_move;
  logic                   sva_move_q;
  state_e                 sva_state_nxt;
  state_e                 sva_from_r;
  state_e                 sva_expect_r;

  always_ff @(posedge i_clk) begin
    sva_valid_r <= i_rst_n;
    if (!i_rst_n) begin
      sva_diff_q <= 1'b0;
      sva_step_q <= 1'b0;
    end else begin
      sva_diff_q <= i_tdiff_valid;
      sva_step_q <= i_step;
    end
  end

  // An applied difference is decided in the clock after its valid, with the
  // servo enabled on a follower, without a step in either clock and while no
  // update runs. |e| is 2^31 for e = -2^31.
  assign sva_ctrl_on = i_ctrl.servo_en && !i_ctrl.reference;
  assign sva_applied = sva_ctrl_on && sva_diff_q && !i_step && !sva_step_q && !i_servo_stat.busy;
  assign sva_mag = i_tdiff[DIFF_W-1] ? {1'b0, ~i_tdiff} + 1'b1 : {1'b0, i_tdiff};
  assign sva_small = sva_mag < (DIFF_W + 1)'({lock_thresh_r, NS_LOW'(0)});
  assign sva_large = sva_mag > (DIFF_W + 1)'({unlock_thresh_r, NS_LOW'(0)});
  assign sva_lock_count = (lock_count_r == '0) ? (COUNT_W + 1)'(1) : (COUNT_W + 1)'(lock_count_r);
  assign sva_lock = sva_applied && (state_r == ACQUIRE) && sva_small &&
                    (sva_count_r + 1'b1 >= sva_lock_count);
  assign sva_lost = sva_ctrl_on && !i_step && !sva_applied && (sva_ref_left_r == '0) &&
                    ((state_r == ACQUIRE) || (state_r == TRACK));

  always_comb begin
    sva_state_nxt = state_r;
    if (!sva_ctrl_on) begin
      sva_state_nxt = FREE_RUN;
    end else if (i_step) begin
      sva_state_nxt = ACQUIRE;
    end else if (sva_applied) begin
      if (state_r == TRACK) begin
        sva_state_nxt = sva_large ? ACQUIRE : TRACK;
      end else begin
        sva_state_nxt = sva_lock ? TRACK : ACQUIRE;
      end
    end else if (sva_lost) begin
      sva_state_nxt = HOLDOVER_EN ? HOLDOVER : FREE_RUN;
    end
  end

  // A move is due N clocks after an entry to free-run or the last move, and
  // the last clock of reset counts as an entry with N = 16,667
  assign sva_move = (state_r == FREE_RUN) && (sva_state_nxt == FREE_RUN) && (sva_move_left_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_count_r     <= '0;
      sva_ref_left_r  <= '1;
      sva_move_left_r <= INTERVAL_RESET - 1'b1;
      sva_move_q      <= 1'b0;
    end else begin
      if (sva_ctrl_on && (i_step || (sva_applied &&
                                     !((state_r == ACQUIRE) && sva_small && !sva_lock)))) begin
        sva_count_r <= '0;
      end else if (sva_applied) begin
        sva_count_r <= sva_count_r + 1'b1;
      end
      if (sva_ctrl_on && (i_step || sva_applied)) begin
        sva_ref_left_r <= ((ref_timeout_r == '0) ? TIMER_W'(1) : ref_timeout_r) - 1'b1;
      end else if (sva_ref_left_r != '0) begin
        sva_ref_left_r <= sva_ref_left_r - 1'b1;
      end
      if (sva_move || ((state_r != FREE_RUN) && (sva_state_nxt == FREE_RUN))) begin
        sva_move_left_r <= ((interval_r < TIMER_W'(FREERUN_MIN)) ? TIMER_W'(FREERUN_MIN)
                                                                 : interval_r) - 1'b1;
      end else if (sva_move_left_r != '0) begin
        sva_move_left_r <= sva_move_left_r - 1'b1;
      end
      sva_move_q <= sva_move;
    end
    sva_from_r   <= state_r;
    sva_expect_r <= sva_state_nxt;
  end

  // A difference decided while an update runs is dropped: DROPPED is set and
  // no update starts. The decision and the clocks after a move are kept in
  // registers, cleared in reset, in place of |=> and |=> [* FREERUN_MIN - 1].
  logic                           sva_busy_drop_r;
  logic [$clog2(FREERUN_MIN)-1:0] sva_move_gap_r;

  always_ff @(posedge i_clk) begin
    sva_busy_drop_r <= i_rst_n && sva_ctrl_on && sva_diff_q && i_servo_stat.busy;
    if (!i_rst_n) begin
      sva_move_gap_r <= '0;
    end else if (do_move) begin
      sva_move_gap_r <= $clog2(FREERUN_MIN)'(FREERUN_MIN - 1);
    end else if (sva_move_gap_r != '0) begin
      sva_move_gap_r <= sva_move_gap_r - 1'b1;
    end
  end

  a_drop_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_busy_drop_r |-> dropped_r && !(o_servo_cmd.valid && !o_servo_cmd.move));

  a_move_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_move_gap_r != '0 |-> !do_move);

  // Follow TRIM_CLAMP as the host writes it
  logic [CLAMP_W-1:0] sva_clamp_r;
  logic [CLAMP_W-1:0] sva_clamp_written;

  always_comb begin
    for (int i = 0; i < CLAMP_W; i++) begin
      sva_clamp_written[i] = i_reg_req.wstrb[WORD_W/8+i/8] ? i_reg_req.wdata[WORD_W+i]
                                                           : sva_clamp_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_clamp_r <= CLAMP_MAX;
    end else if (i_reg_req.wr && !i_reg_req.dg &&
                 (i_reg_req.addr[11:3] == REG_TRIM_CLAMP[11:3])) begin
      sva_clamp_r <= sva_clamp_written;
    end
  end

  // Check the state changes, commands and events at the clock edge, where the
  // inputs driven at the falling edge and the registers hold the values that a
  // concurrent assertion samples. Each |=> has a register of its antecedent,
  // cleared by reset as disable iff ends its attempts. The copy for $past is
  // taken in reset too, as $past sees it in the first clock after reset.
  logic sva_off_r;
  logic sva_step_on_r;
  logic sva_step_r;
  logic sva_track_prev_r;

  always @(posedge i_clk) begin
    sva_off_r        <= i_rst_n && (~i_ctrl.servo_en || i_ctrl.reference);
    sva_step_on_r    <= i_rst_n && (i_step && i_ctrl.servo_en && !i_ctrl.reference);
    sva_step_r       <= i_rst_n && i_step;
    sva_track_prev_r <= state_r == TRACK;

    if (i_rst_n) begin
      // Leave for free-run whenever the servo may not steer
      if (sva_off_r) a_ctrl_free : assert (state_r == FREE_RUN);

      // A step leads to acquire on an enabled follower and never to holdover
      if (sva_step_on_r) a_step_acquire : assert (state_r == ACQUIRE);

      if (sva_step_r) a_step_not_holdover : assert (state_r != HOLDOVER);

      // Track is entered only from acquire, at the LOCK_COUNT-th consecutive
      // difference below LOCK_THRESH, and always then
      if (sva_valid_r && (sva_from_r != TRACK))
        a_lock_entry : assert ((state_r == TRACK) == (sva_expect_r == TRACK));

      // Holdover is entered exactly when the reference is lost
      if (sva_valid_r && (sva_from_r != HOLDOVER))
        a_holdover_entry : assert ((state_r == HOLDOVER) == (sva_expect_r == HOLDOVER));

      // Holdover and track lead only to the states that the decision rules give
      if (sva_valid_r && (sva_from_r == HOLDOVER))
        a_holdover_exit : assert (state_r == sva_expect_r);

      if (sva_valid_r && (sva_from_r == TRACK)) a_unlock : assert (state_r == sva_expect_r);

      // A free-run move is presented in the clock after each decision clock in
      // which one is due and the monitor stays in free-run, and at no other time
      a_move_when_due : assert ((o_servo_cmd.valid && o_servo_cmd.move) == sva_move_q);

      // The fields of a command are those of the state in force in its valid clock
      if (cmd_valid_r)
        a_fields_state :
        assert (cmd_move_r == (state_r == FREE_RUN) && cmd_track_r == (state_r == TRACK));

      // An update runs in acquire or track with the gains and slew limit of that state
      if (o_servo_cmd.valid && !o_servo_cmd.move)
        a_update_fields :
        assert (((state_r == ACQUIRE) || (state_r == TRACK)) &&
                (o_servo_cmd.slew == ((state_r == TRACK) ? slew_track_r : slew_acq_r)) &&
                (o_servo_cmd.operand.gains.gain_p ==
                 gain_r[(state_r == TRACK) ? GAIN_TRACK_P : GAIN_ACQ_P]) &&
                (o_servo_cmd.operand.gains.gain_i ==
                 gain_r[(state_r == TRACK) ? GAIN_TRACK_I : GAIN_ACQ_I]));

      // The clamp in force is TRIM_CLAMP as the host wrote it, limited to the
      // largest clamp
      a_clamp_in_force :
      assert (o_servo_cmd.clamp == ((sva_clamp_r > CLAMP_MAX) ? CLAMP_MAX : sva_clamp_r));

      // Lock and lost events follow their state changes
      if (o_irq_lock) a_lock_event : assert (sva_track_prev_r != (state_r == TRACK));

      if (o_irq_ref_lost)
        a_lost_event : assert (ref_lost_r && (state_r == (HOLDOVER_EN ? HOLDOVER : FREE_RUN)));
    end
  end
  // verilator coverage_on
`endif

endmodule
