// SYNC placement rule proof harness

module fv_sync_place #(
    parameter int SIGMA = 52,
    parameter int STEPS = 1
) (
    input logic              i_clk,
    input logic signed [7:0] i_delta,
    input logic        [4:0] i_grid,
    input logic        [6:0] i_init_phase,
    input logic        [6:0] i_init_period
);

  // Quarter units of 2^-8 ns, one fine step is 120 of them. SIGMA is the
  // slew term in quarter units and STEPS the bound of the specification.
  localparam int SUB = 4;
  localparam int SPAN = 30 * SUB;

  logic               init_r = 1'b1;
  logic        [ 6:0] phase_r;
  logic        [ 6:0] period_r;
  logic signed [ 9:0] err0_r;
  logic signed [ 9:0] err1_r;
  logic        [ 1:0] edges_r;

  logic        [ 8:0] period_sum;
  logic        [ 6:0] period_new;
  logic        [ 7:0] phase_sum;
  logic        [ 6:0] phase_new;
  logic        [ 4:0] grid;
  logic        [ 8:0] pos;
  logic               valid;
  logic               defer;
  logic        [ 3:0] code;
  logic               fall;
  logic        [ 4:0] index;
  logic               up;
  logic signed [ 9:0] err_new;
  logic signed [11:0] curve;

  // Next ideal edge, its phase within the step and any grid index
  assign period_sum = {2'b00, period_r} + 9'(signed'(i_delta)) + 9'(SPAN);
  assign period_new = (period_sum >= 9'(2 * SPAN)) ? 7'(period_sum - 9'(2 * SPAN)) :
                      (period_sum >= 9'(SPAN)) ? 7'(period_sum - 9'(SPAN)) : 7'(period_sum);
  assign phase_sum = {1'b0, phase_r} + {1'b0, period_new};
  assign phase_new = (phase_sum >= 8'(SPAN)) ? 7'(phase_sum - 8'(SPAN)) : 7'(phase_sum);
  assign grid = i_grid;
  assign pos = 9'(grid) * 9'd30 + 9'(phase_new / 7'(SUB));

  odc_sync_place u_dut (
      .i_clk  (i_clk),
      .i_rst_n(~init_r),
      .i_clear(1'b0),
      .i_valid(~init_r),
      .i_fall (1'b0),
      .i_pos  (pos),
      .o_valid(valid),
      .o_defer(defer),
      .o_code (code),
      .o_fall (fall)
  );

  // Recover the choice and the true placement error
  assign index   = defer ? 5'd16 : {1'b0, code};
  assign up      = (index == grid);
  assign err_new = up ? 10'(SPAN) - 10'(phase_new) : -10'(phase_new);
  assign curve   = 12'(signed'(i_delta)) + 12'(err_new) - 12'(err0_r) - 12'(err0_r) + 12'(err1_r);

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (init_r) begin
      phase_r  <= i_init_phase;
      period_r <= i_init_period;
      edges_r  <= '0;
    end else begin
      phase_r  <= phase_new;
      period_r <= period_new;
      err1_r   <= err0_r;
      err0_r   <= err_new;
      if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;
    end
  end

  // A hit in the last possible clock gives grid index 0, which only a phase
  // within the trim's 0.24 units below the next grid point can reach
  always_comb begin
    assume ((i_delta >= -8'(SIGMA)) && (i_delta <= 8'(SIGMA)));
    assume ((i_grid <= 5'd16) && ((i_grid != 5'd0) || (phase_new == 7'(SPAN - 1))));
    if (init_r) assume ((i_init_phase < 7'(SPAN)) && (i_init_period < 7'(SPAN)));
  end

  always_ff @(posedge i_clk) begin
    if (!init_r) begin
      assert (index == grid - 5'd1 || index == grid);
      assert ((err_new > -10'(SPAN)) && (err_new <= 10'(SPAN)));
      assert (!fall && (valid || defer));
      if (edges_r == 2'd2) assert ((curve >= -12'(STEPS * SPAN)) && (curve <= 12'(STEPS * SPAN)));
    end
  end

endmodule
