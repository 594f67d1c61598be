// Drift servo proof harness

module fv_servo
  import odc_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input servo_cmd_t i_servo_cmd
);

  localparam int WIDE_W = SERVO_W + 2;
  localparam int LAST_AGE = 5;
  localparam logic signed [WIDE_W-1:0] LIMIT = WIDE_W'(TRIM_CLAMP_MAX);
  localparam logic signed [31:0] ONE_AFTER_SHIFT = 32'sh0001_0000;
  localparam int STAGES = 6;
  localparam logic signed [WIDE_W-1:0] SAT_HIGH = WIDE_W'((1 << (SERVO_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] SAT_LOW = -WIDE_W'(1 << (SERVO_W - 1));

  servo_stat_t              stat;
  logic signed [TRIM_W-1:0] trim;

  logic                     init_r = 1'b1;
  logic                     rst_n_q;
  logic        [       2:0] age_r;
  logic                     running;
  servo_cmd_t               cmd_q;
  servo_cmd_t               cmd_v;
  logic signed [WIDE_W-1:0] trim_now;
  logic signed [WIDE_W-1:0] trim_q;
  logic signed [WIDE_W-1:0] slew_q;
  logic signed [WIDE_W-1:0] clamp_q;
  logic signed [WIDE_W-1:0] trim_abs;
  logic signed [WIDE_W-1:0] trim_q_abs;
  logic signed [WIDE_W-1:0] integ;
  logic                     rest_r;
  logic                     lone_r;
  logic                     lone_nxt;
  logic                     lone_strong_r;

  odc_servo u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_servo_cmd (i_servo_cmd),
      .o_servo_stat(stat),
      .o_trim      (trim)
  );

  // Start in reset
  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Track the command in progress, as the monitor does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (i_servo_cmd.valid) begin
      age_r <= 3'd1;
    end else if (i_servo_cmd.flush || age_r == LAST_AGE) begin
      age_r <= '0;
    end else if (age_r != '0) begin
      age_r <= age_r + 3'd1;
    end
    cmd_q   <= i_servo_cmd;
    rst_n_q <= i_rst_n;
    if (i_servo_cmd.valid) cmd_v <= i_servo_cmd;
  end

  assign running = (age_r != '0) && !i_servo_cmd.flush;

  // Keep to the command rules of the monitor
  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (i_servo_cmd.clamp <= SERVO_W'(TRIM_CLAMP_MAX));
    if (i_servo_cmd.valid) assume (!running);
    if (running) assume (i_servo_cmd.move == cmd_v.move);
    if (running && age_r == 3'd1 && !cmd_v.move) assume (i_servo_cmd.tdiff == cmd_v.tdiff);
  end

  // Trim of this clock and of the clock before
  assign trim_now = WIDE_W'(trim);
  assign trim_abs = trim_now[WIDE_W-1] ? -trim_now : trim_now;
  assign trim_q_abs = trim_q[WIDE_W-1] ? -trim_q : trim_q;
  assign integ = -WIDE_W'(u_dut.integ_r);
  assign slew_q = WIDE_W'({2'b00, cmd_v.slew});
  assign clamp_q = WIDE_W'({3'b000, cmd_v.clamp});

  always_ff @(posedge i_clk) trim_q <= trim_now;

  // From rest, a lone positive difference with no other command
  assign lone_nxt = i_servo_cmd.valid ? (rest_r && !i_servo_cmd.move && (i_servo_cmd.tdiff > 0))
                                      : lone_r && !i_servo_cmd.flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rest_r        <= 1'b1;
      lone_r        <= 1'b0;
      lone_strong_r <= 1'b0;
    end else begin
      if (i_servo_cmd.valid) rest_r <= 1'b0;
      lone_r <= lone_nxt;
      if (i_servo_cmd.valid) begin
        lone_strong_r <= lone_nxt && (i_servo_cmd.tdiff >= ONE_AFTER_SHIFT)
                && (i_servo_cmd.clamp != '0) && (i_servo_cmd.slew != '0);
      end
    end
  end

  // Properties
  always_comb begin
    if (!init_r && i_rst_n) begin
      // The trim never leaves the largest clamp
      assert (trim_abs <= LIMIT);

      // The integrator stays within its bound
      assert ((integ <= LIMIT) && (integ >= -LIMIT));
      assert (u_dut.windup_r != 2'b11);
    end

    if (!init_r && i_rst_n && rst_n_q) begin
      // Every change of the trim is within the slew limit of its command
      // The command of a change is the last valid one, read at its valid.
      if (trim_now != trim_q) begin
        assert ((trim_now - trim_q <= slew_q) && (trim_q - trim_now <= slew_q));
        // A trim inside the clamp stays inside it
        if (trim_q_abs <= clamp_q) assert (trim_abs <= clamp_q);
      end
    end

    if (!init_r && i_rst_n) begin
      // Anti-windup: the integrator I = -J never moves toward a clamped side
      if (u_dut.stage_r[2] && !i_servo_cmd.flush) begin
        if (u_dut.windup_base_r == 2'b01) assert (u_dut.integral_nxt <= u_dut.integral_r);
        if (u_dut.windup_base_r == 2'b10) assert (u_dut.integral_nxt >= u_dut.integral_r);
      end

      // A lone positive difference from rest never speeds the node up
      if (lone_r) assert (trim_now <= 0);
      if (lone_r && lone_strong_r && age_r == '0 && !rest_r) assert (trim_now < 0);
    end
  end

  // Relate the pipeline to the stored state, so that induction closes
  logic        [  STAGES:2] stage;
  logic signed [WIDE_W-1:0] clamp_run;
  logic signed [WIDE_W-1:0] slew_run;
  logic signed [WIDE_W-1:0] stored_trim;
  logic signed [WIDE_W-1:0] operand;
  logic signed [WIDE_W-1:0] integral;

  assign stage = u_dut.stage_r;
  assign clamp_run = clamp_q;
  assign slew_run = slew_q;
  assign stored_trim = WIDE_W'(u_dut.trim_r);
  assign operand = u_dut.operand_r;
  assign integral = u_dut.integral_r;

  always_comb begin
    if (!init_r) begin
      assert ((stage & (stage - 1'b1)) == '0);
      for (int k = 1; k <= LAST_AGE; k++) begin
        assert ((age_r == 3'(k)) == stage[k+1]);
      end
      assert (age_r <= LAST_AGE);
      if (stage != '0) begin
        assert (WIDE_W'({3'b000, u_dut.clamp_r}) == clamp_run);
        assert (u_dut.windup_base_r != 2'b11);
      end
      if (stage[2]) assert (u_dut.high_bound_r == slew_run);
      if (stage != '0 && !stage[2]) begin
        assert (u_dut.low_bound_r == stored_trim - slew_run);
        assert (u_dut.high_bound_r == stored_trim + slew_run);
      end
      if (stage[2]) begin
        assert ((integral <= LIMIT) && (integral >= -LIMIT));
        assert ((operand <= SAT_HIGH) && (operand >= SAT_LOW));
      end
      if (stage[4] || stage[5] || stage[6]) begin
        assert ((integral <= clamp_run) && (integral >= -clamp_run));
      end
      if (stage[6]) begin
        assert ((operand <= clamp_run) && (operand >= -clamp_run));
        assert (u_dut.windup_new_r != 2'b11);
      end

      // Rest and the lone difference, stage by stage
      if (rest_r) begin
        assert ((stage == '0) && (age_r == '0) && !lone_r);
        assert ((u_dut.trim_r == '0) && (u_dut.integ_r == '0) && (u_dut.windup_r == 2'b00));
      end
      if (lone_r) assert (!rest_r);
      if (lone_r && stage != '0) assert (u_dut.trim_r == '0);
      if (lone_r && stage[2]) begin
        assert ((operand >= 0) && (integral == 0) && (u_dut.windup_base_r == 2'b00));
        assert (!cmd_v.move && (cmd_v.tdiff > 0) && (cmd_q.tdiff == cmd_v.tdiff));
        assert (u_dut.gain_p_r == cmd_v.operand.gains.gain_p);
      end
      if (lone_r && (stage[3] || stage[4])) assert ((operand >= 0) && (integral <= 0));
      if (lone_r && (stage[5] || stage[6])) assert (operand <= 0);
      if (lone_r && stage != '0) assert (!cmd_v.move);
      if (lone_r && lone_strong_r && stage != '0) begin
        assert ((cmd_v.clamp != '0) && (cmd_v.slew != '0));
      end
      if (lone_r && lone_strong_r && stage[2]) assert (cmd_v.tdiff >= ONE_AFTER_SHIFT);
      if (lone_r && lone_strong_r && (stage[3] || stage[4])) assert (operand >= 1);
      if (lone_r && lone_strong_r && (stage[5] || stage[6])) assert (operand <= -1);
      if (lone_r && lone_strong_r && stage == '0 && !rest_r) assert (u_dut.trim_r < 0);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (u_dut.commit && (u_dut.trim_nxt - trim_now == slew_q) && (slew_q != 0));
      cover (u_dut.stage_r[2] && u_dut.hold);
      cover (u_dut.windup_r == 2'b10);
      cover (trim_now < 0 && lone_r);
      cover (i_servo_cmd.flush && u_dut.stage_r[6]);
      cover (stat.check && stat.trim != '0);
    end
  end

endmodule
