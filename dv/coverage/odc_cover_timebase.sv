// Otley-DC time base cover points

module odc_cover_timebase (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_prepare,
    input logic i_land,
    input logic i_after_land,
    input logic i_lo_carry
);

  // Write requests around a carry of the low nanosecond word
  covergroup cg_carry @(posedge i_clk);
    option.per_instance = 0;
    prepare: coverpoint i_lo_carry iff (i_rst_n && i_prepare) {bins on_carry = {1'b1};}
    land: coverpoint i_lo_carry iff (i_rst_n && i_land) {bins on_carry = {1'b1};}
    after_land: coverpoint i_lo_carry iff (i_rst_n && i_after_land) {bins on_carry = {1'b1};}
  endgroup

  cg_carry carry_points = new();

endmodule

// Attach the carry window points to every time base, in the top level and alone
bind odc_timebase odc_cover_timebase u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_prepare   (stage_valid_r),
    .i_land      (land_r),
    .i_after_land(step_r),
    .i_lo_carry  (lo_carry)
);
