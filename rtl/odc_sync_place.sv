// Otley-DC SYNC fine placement

module odc_sync_place #(
    parameter int POS_W = 9,
    parameter int ERR_W = 6
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_valid,
    input  logic             i_fall,
    input  logic [POS_W-1:0] i_pos,
    output logic             o_valid,
    output logic             o_defer,
    output logic [      3:0] o_code,
    output logic             o_fall
);

  localparam int STEP = 30;
  localparam int HALF = 15;
  localparam int LAST_CODE = 16;

  logic        [      3:0] pos_hi;
  logic        [      4:0] pos_lo;
  logic        [      5:0] fold;
  logic        [      1:0] carry;
  logic        [      4:0] phase;
  logic        [      4:0] grid;
  logic signed [ERR_W-1:0] err_prev;
  logic signed [  ERR_W:0] err_sum;
  logic                    up;
  logic        [      4:0] index;
  logic signed [ERR_W-1:0] err_new;
  logic                    last_code;

  logic signed [ERR_W-1:0] err_rise_r;
  logic signed [ERR_W-1:0] err_fall_r;

  // Split the position into grid index and phase. The position is
  // 32 * hi + lo = 30 * hi + (2 * hi + lo), and the folded sum is below 62.
  assign pos_hi = i_pos[8:5];
  assign pos_lo = i_pos[4:0];
  assign fold   = {1'b0, pos_hi, 1'b0} + {1'b0, pos_lo};

  always_comb begin
    if (fold >= 6'(2 * STEP)) begin
      carry = 2'd2;
    end else if (fold >= 6'(STEP)) begin
      carry = 2'd1;
    end else begin
      carry = 2'd0;
    end
  end

  assign phase     = 5'(fold - 6'(carry) * 6'(STEP));
  assign grid      = {1'b0, pos_hi} + {3'b000, carry};

  // Choose floor or floor plus one step
  assign err_prev  = i_fall ? err_fall_r : err_rise_r;
  assign err_sum   = (ERR_W + 1)'(err_prev) + $signed({2'b00, phase});
  assign up        = (grid == '0) | (err_sum > (ERR_W + 1)'(HALF));
  assign index     = grid - 5'd1 + {4'b0000, up};
  assign err_new   = up ? ERR_W'(STEP) - $signed({1'b0, phase}) : -$signed({1'b0, phase});

  // Code 16 takes the last grid point and a step up. Test for that directly,
  // because the index sum is too late for the output path.
  assign last_code = (grid == 5'(LAST_CODE)) & up;
  assign o_valid   = i_valid & ~last_code;
  assign o_defer   = i_valid & last_code;
  assign o_code    = index[3:0];
  assign o_fall    = i_fall;

  // Keep the last placement error of each edge type
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      err_rise_r <= '0;
      err_fall_r <= '0;
    end else if (i_valid) begin
      if (i_fall) begin
        err_fall_r <= err_new;
      end else begin
        err_rise_r <= err_new;
      end
    end
  end

`ifndef SYNTHESIS
  position_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_pos >= POS_W'(29)) && (i_pos <= POS_W'(509)));

  last_code_is_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> last_code == (index == 5'(LAST_CODE)));

  phase_below_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (phase < 5'(STEP)) && (grid <= 5'(LAST_CODE)));

  error_within_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (err_rise_r > -ERR_W'(STEP)) && (err_rise_r <= ERR_W'(STEP)) &&
    (err_fall_r > -ERR_W'(STEP)) && (err_fall_r <= ERR_W'(STEP)));
`endif

endmodule
