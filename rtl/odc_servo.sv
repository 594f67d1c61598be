// Otley-DC drift servo

module odc_servo
  import odc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  servo_cmd_t               i_servo_cmd,
    output servo_stat_t              o_servo_stat,
    output logic signed [TRIM_W-1:0] o_trim
);

  localparam int WIDE_W = SERVO_W + 2;
  localparam int DIFF_W = 32;
  localparam int EXT_FRAC_W = 16;
  localparam int EXT_W = 2 * DIFF_W - EXT_FRAC_W;
  localparam int STAGES = 6;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t CLAMP_LIMIT = wide_t'(TRIM_CLAMP_MAX);

  // Windup flag, the side on which the last output was clamped
  typedef enum logic [1:0] {
    WIND_NONE = 2'b00,
    WIND_HIGH = 2'b01,
    WIND_LOW  = 2'b10
  } windup_e;

  // Stage valids, stage k runs k - 1 clocks after the command valid
  logic        [   STAGES:2] stage_r;
  logic        [   STAGES:2] stage_nxt;
  logic                      flush;
  logic                      commit;

  // Working registers, reused from stage to stage
  // The integrator is kept negated (J = -I), so the preset J = trim and the
  // output u = J - P need no negation.
  wide_t                     operand_r;
  wide_t                     operand_nxt;
  wide_t                     integral_r;
  wide_t                     integral_nxt;
  logic signed [ GAIN_W-1:0] gain_p_r;
  logic        [CLAMP_W-1:0] clamp_r;
  wide_t                     low_bound_r;
  wide_t                     high_bound_r;
  windup_e                   windup_base_r;
  windup_e                   windup_new_r;
  windup_e                   windup_new_nxt;

  // Stored state
  logic signed [SERVO_W-1:0] trim_r;
  logic signed [SERVO_W-1:0] integ_r;
  windup_e                   windup_r;
  logic                      check_go_r;
  logic                      check_r;

  // Datapath signals
  logic signed [ GAIN_W-1:0] shift_count;
  logic signed [SERVO_W-1:0] shifted;
  wide_t                     clamp_wide;
  wide_t                     neg_clamp_wide;
  wide_t                     slew_wide;
  wide_t                     trim_wide;
  logic                      integral_outside;
  wide_t                     integral_clamped;
  logic                      operand_outside;
  wide_t                     operand_clamped;
  logic                      clamped_high;
  logic                      clamped_low;
  logic                      hold;
  wide_t                     trim_nxt;

  // Shift e by a signed count and saturate to the stored width
  // Inverting the sign bit of the count adds 16, so the value is shifted left
  // by count + 16 and the 16 extra bits are dropped, with no subtract.
  function automatic logic signed [SERVO_W-1:0] shift_sat(input logic signed [DIFF_W-1:0] value,
                                                          input logic signed [GAIN_W-1:0] count);
    logic        [   2*DIFF_W-1:0] extended;
    logic        [     GAIN_W-1:0] amount;
    logic signed [      EXT_W-1:0] moved;
    logic        [EXT_W-SERVO_W:0] top;
    extended = {{DIFF_W{value[DIFF_W-1]}}, value};
    amount   = {~count[GAIN_W-1], count[GAIN_W-2:0]};
    extended = extended << amount;
    moved    = extended[2*DIFF_W-1:EXT_FRAC_W];
    top      = moved[EXT_W-1:SERVO_W-1];
    if ((&top) || !(|top)) begin
      shift_sat = moved[SERVO_W-1:0];
    end else begin
      shift_sat = {moved[EXT_W-1], {(SERVO_W - 1) {~moved[EXT_W-1]}}};
    end
  endfunction

  // Test |value| > clamp on the one's complement, the sign as carry in
  function automatic logic beyond(input wide_t value, input wide_t limit);
    logic              sign;
    logic [WIDE_W-1:0] ones;
    logic [WIDE_W-1:0] inverse;
    logic [  WIDE_W:0] sum;
    sign    = value[WIDE_W-1];
    ones    = value ^ {WIDE_W{sign}};
    inverse = ~limit;
    sum     = {1'b0, ones} + {1'b0, inverse} + {{WIDE_W{1'b0}}, sign};
    beyond  = sum[WIDE_W];
  endfunction

  // Limit a value to [low, high]
  function automatic wide_t limit(input wide_t value, input wide_t low, input wide_t high);
    if (value > high) begin
      limit = high;
    end else if (value < low) begin
      limit = low;
    end else begin
      limit = value;
    end
  endfunction

  assign flush = i_servo_cmd.flush;
  assign commit = stage_r[STAGES] & ~flush;

  assign clamp_wide = wide_t'({1'b0, clamp_r});
  assign neg_clamp_wide = -clamp_wide;
  assign trim_wide = wide_t'(trim_r);

  // Read the command's slew where it waits until stage 2
  assign slew_wide = high_bound_r;

  // Share one shifter, integral count first
  // The proportional count is picked by the stage flag rather than by the
  // command valid, which fans out widely and starts the servo's latest path. A
  // new command meets stage 2 only together with a flush.
  assign shift_count = (stage_r[2] && !flush) ? gain_p_r : i_servo_cmd.operand.gains.gain_i;
  assign shifted = shift_sat(i_servo_cmd.tdiff, shift_count);

  // Clamp the integrator and the output symmetrically
  // Each register has a comparator of its own. A shared one needs the stage
  // flag to select its input in front of the carry chain, which missed the
  // clock at the slow corner.
  assign integral_outside = beyond(integral_r, clamp_wide);
  assign integral_clamped = !integral_outside ? integral_r
      : (integral_r[WIDE_W-1] ? neg_clamp_wide : clamp_wide);

  assign operand_outside = beyond(operand_r, clamp_wide);
  assign clamped_high = operand_outside && !operand_r[WIDE_W-1];
  assign clamped_low = operand_outside && operand_r[WIDE_W-1];
  assign operand_clamped = clamped_high ? clamp_wide : (clamped_low ? neg_clamp_wide : operand_r);

  // Hold the integrator where it would push a clamped output further out
  assign hold = ((windup_base_r == WIND_HIGH) && operand_r[WIDE_W-1])
      || ((windup_base_r == WIND_LOW) && !operand_r[WIDE_W-1] && (operand_r != '0));

  // Step the working registers, one carry chain per stage
  always_comb begin
    operand_nxt    = operand_r;
    integral_nxt   = integral_r;
    windup_new_nxt = windup_new_r;
    if (i_servo_cmd.valid) begin
      operand_nxt  = i_servo_cmd.move ? wide_t'(i_servo_cmd.operand.host_trim) : wide_t'(shifted);
      integral_nxt = i_servo_cmd.preset ? trim_wide : wide_t'(integ_r);
    end else if (stage_r[2]) begin
      if (!i_servo_cmd.move) begin
        operand_nxt = wide_t'(shifted);
      end
      integral_nxt = integral_r - (hold ? '0 : operand_r);
    end else if (stage_r[3]) begin
      integral_nxt = integral_clamped;
    end else if (stage_r[4]) begin
      if (!i_servo_cmd.move) begin
        operand_nxt = integral_r - operand_r;
      end
    end else if (stage_r[5]) begin
      operand_nxt = operand_clamped;
      if (clamped_high) begin
        windup_new_nxt = WIND_HIGH;
      end else if (clamped_low) begin
        windup_new_nxt = WIND_LOW;
      end else begin
        windup_new_nxt = WIND_NONE;
      end
    end
  end

  // Keep the new trim within the slew bounds around the trim in force
  assign trim_nxt = limit(operand_r, low_bound_r, high_bound_r);

  // Advance the stages, a flush discards all but a new command
  always_comb begin
    stage_nxt[2] = i_servo_cmd.valid;
    for (int k = 3; k <= STAGES; k++) begin
      stage_nxt[k] = stage_r[k-1] & ~flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r    <= '0;
      trim_r     <= '0;
      integ_r    <= '0;
      windup_r   <= WIND_NONE;
      check_go_r <= 1'b0;
      check_r    <= 1'b0;
    end else begin
      stage_r    <= stage_nxt;
      check_go_r <= commit & ~i_servo_cmd.move;
      check_r    <= check_go_r;
      if (commit) begin
        trim_r <= trim_nxt[SERVO_W-1:0];
      end
      if (commit && !i_servo_cmd.move) begin
        integ_r  <= integral_r[SERVO_W-1:0];
        windup_r <= windup_new_r;
      end
    end
  end

  // Load the working registers, qualified by the stage valids
  always_ff @(posedge i_clk) begin
    operand_r    <= operand_nxt;
    integral_r   <= integral_nxt;
    windup_new_r <= windup_new_nxt;
    if (i_servo_cmd.valid) begin
      gain_p_r      <= i_servo_cmd.operand.gains.gain_p;
      clamp_r       <= i_servo_cmd.clamp;
      windup_base_r <= i_servo_cmd.preset ? WIND_NONE : windup_r;
    end

    // Bound the new trim around the trim in force
    // The slew waits in the high bound from valid until stage 2 forms both
    // bounds, which keeps the monitor's slew select off the adders' path.
    if (i_servo_cmd.valid) begin
      high_bound_r <= wide_t'({2'b00, i_servo_cmd.slew});
    end else if (stage_r[2]) begin
      low_bound_r  <= trim_wide - slew_wide;
      high_bound_r <= trim_wide + slew_wide;
    end
  end

  assign o_trim = TRIM_W'(trim_r);
  assign o_servo_stat.busy = (i_servo_cmd.valid & ~i_servo_cmd.move)
      | (~flush & ~i_servo_cmd.move & (|stage_r[STAGES-1:2]));
  assign o_servo_stat.check = check_r;
  assign o_servo_stat.trim = trim_r;

`ifndef SYNTHESIS
  // verilator coverage_off
  wide_t sva_trim_abs;
  wide_t sva_new_abs;
  wide_t sva_integral_abs;

  assign sva_trim_abs = trim_wide[WIDE_W-1] ? -trim_wide : trim_wide;
  assign sva_new_abs = trim_nxt[WIDE_W-1] ? -trim_nxt : trim_nxt;
  assign sva_integral_abs = integral_r[WIDE_W-1] ? -integral_r : integral_r;

  // One command at a time, unless a flush discards the one in progress
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_servo_cmd.valid |-> flush || !(|stage_r));

  a_clamp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_servo_cmd.valid |-> i_servo_cmd.clamp <= CLAMP_W'(TRIM_CLAMP_MAX));

  // The kind of command and its difference stay put while they are read.
  // $stable as a comparison with a copy from the clock before.
  logic                                sva_move_prev_r;
  logic [$bits(i_servo_cmd.tdiff)-1:0] sva_tdiff_prev_r;

  always_ff @(posedge i_clk) begin
    sva_move_prev_r  <= i_servo_cmd.move;
    sva_tdiff_prev_r <= i_servo_cmd.tdiff;
  end

  a_move_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|stage_r) && !flush |-> i_servo_cmd.move === sva_move_prev_r);

  a_difference_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[2] && !flush && !i_servo_cmd.move |-> i_servo_cmd.tdiff === sva_tdiff_prev_r);

  // Every trim change stays within the slew limit of its command
  wide_t sva_slew_r;

  always_ff @(posedge i_clk) begin
    if (i_servo_cmd.valid) begin
      sva_slew_r <= wide_t'({2'b00, i_servo_cmd.slew});
    end
  end

  a_slew_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> (trim_nxt - trim_wide <= sva_slew_r) && (trim_wide - trim_nxt <= sva_slew_r));

  // A clock without a commit is kept as a register, cleared in reset, in place of |=>
  logic                     sva_no_commit_r;
  logic [$bits(trim_r)-1:0] sva_trim_prev_r;

  always_ff @(posedge i_clk) begin
    sva_no_commit_r <= i_rst_n && !commit;
    sva_trim_prev_r <= trim_r;
  end

  a_trim_only_on_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_no_commit_r |-> trim_r === sva_trim_prev_r);

  // The trim never leaves the largest clamp, nor a clamp it was inside
  a_trim_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_trim_abs <= CLAMP_LIMIT);

  a_trim_in_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit && sva_trim_abs <= clamp_wide |-> sva_new_abs <= clamp_wide);

  // The integrator stays within the clamp of its update
  a_integ_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit && !i_servo_cmd.move |-> sva_integral_abs <= clamp_wide);

  a_integ_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wide_t'(integ_r) <= CLAMP_LIMIT) && (wide_t'(integ_r) >= -CLAMP_LIMIT));

  // Anti-windup, the integrator I = -J never moves toward a clamped side
  a_windup_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[2] && !flush && windup_base_r == WIND_HIGH |-> integral_nxt <= integral_r);

  a_windup_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[2] && !flush && windup_base_r == WIND_LOW |-> integral_nxt >= integral_r);

  // From rest, a lone positive difference never speeds the node up
  logic sva_rest_r;
  logic sva_lone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_rest_r <= 1'b1;
      sva_lone_r <= 1'b0;
    end else if (i_servo_cmd.valid) begin
      sva_rest_r <= 1'b0;
      sva_lone_r <= sva_rest_r && !i_servo_cmd.move && (i_servo_cmd.tdiff > 0);
    end else if (flush) begin
      sva_lone_r <= 1'b0;
    end
  end

  a_lone_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_lone_r |-> trim_r <= 0);

  a_windup_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) windup_r inside {WIND_NONE, WIND_HIGH, WIND_LOW});
  // verilator coverage_on
`endif

endmodule
