// Otley-DC time base cover points

module odc_cover_timebase (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_land,
    input logic i_after_land,
    input logic i_lo_carry
);

  // Register each case. A request prepares its upper candidates in the clock
  // before it lands.
  logic lo_carry_prev;
  logic prepare_on_carry;
  logic land_on_carry;
  logic after_land_on_carry;

  always_ff @(posedge i_clk) begin
    lo_carry_prev       <= i_lo_carry;
    prepare_on_carry    <= i_rst_n && i_land && lo_carry_prev;
    land_on_carry       <= i_rst_n && i_land && i_lo_carry;
    after_land_on_carry <= i_rst_n && i_after_land && i_lo_carry;
  end

  // Write requests around a carry of the low nanosecond word. The values are
  // sample() arguments, because Verilator 5.052 samples the signals of one
  // instance for every instance when a covergroup reads them itself.
  covergroup cg_carry with function sample (logic prepare_hit, logic land_hit, logic after_hit);
    option.per_instance = 0;
    prepare: coverpoint prepare_hit {bins on_carry = {1'b1};}
    land: coverpoint land_hit {bins on_carry = {1'b1};}
    after_land: coverpoint after_hit {bins on_carry = {1'b1};}
  endgroup

  cg_carry carry_points = new();

  always @(posedge i_clk) carry_points.sample(prepare_on_carry, land_on_carry, after_land_on_carry);

endmodule

// Attach the carry window points to every time counter, in the top level and alone
bind odc_time_counter odc_cover_timebase u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_land      (land_r),
    .i_after_land(step_r),
    .i_lo_carry  (lo_carry)
);
