// Good frame ends of the datagram engine against its starts of frame

module fv_dgram_open
  import odc_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_sof,
    input logic            i_sof_gbe,
    input logic            i_dg_valid,
    input logic     [11:0] i_dg_addr,
    input logic            i_dg_read,
    input logic            i_dg_write,
    input logic     [ 7:0] i_dg_wdata,
    input logic            i_dg_frame_end,
    input logic            i_dg_frame_ok,
    input logic            i_dg_frame_circ,
    input logic     [ 3:0] i_rev,
    input logic     [ 3:0] i_port_speed,
    input logic            i_stale_event,
    input logic            i_arm_start,
    input ctrl_t           i_ctrl,
    input logic            i_step,
    input logic            i_pair_dg,
    input reg_req_t        i_reg_req,
    input logic     [63:0] i_dg_rdata,
    input logic            i_seq_gnt,
    input seq_res_t        i_seq_res
);

  odc_dgram u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sof          (i_sof),
      .i_sof_gbe      (i_sof_gbe),
      .i_dg_valid     (i_dg_valid),
      .i_dg_addr      (i_dg_addr),
      .i_dg_read      (i_dg_read),
      .i_dg_write     (i_dg_write),
      .i_dg_wdata     (i_dg_wdata),
      .o_dg_rdata     (),
      .o_dg_rvalid    (),
      .i_dg_frame_end (i_dg_frame_end),
      .i_dg_frame_ok  (i_dg_frame_ok),
      .i_dg_frame_circ(i_dg_frame_circ),
      .i_rev          (i_rev),
      .i_port_speed   (i_port_speed),
      .i_stale_event  (i_stale_event),
      .i_arm_start    (i_arm_start),
      .i_ctrl         (i_ctrl),
      .i_step         (i_step),
      .i_pair_dg      (i_pair_dg),
      .o_pair_arm     (),
      .i_reg_req      (i_reg_req),
      .o_reg_rsp      (),
      .o_dg_req       (),
      .i_dg_rdata     (i_dg_rdata),
      .o_seq_req      (),
      .i_seq_gnt      (i_seq_gnt),
      .o_seq_opnd     (),
      .i_seq_res      (i_seq_res),
      .o_delay        (),
      .o_offset       (),
      .o_tdiff_valid  (),
      .o_tdiff        (),
      .o_irq_tdiff    (),
      .o_irq_err      ()
  );

  // Start in reset, everything else is free
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Track a start of frame of the staging unit since the last reset clock
  logic opened_r = 1'b0;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) opened_r <= 1'b0;
    else if (u_dut.u_path.i_sof) opened_r <= 1'b1;
  end

  // The staging unit sees a good frame end only in a frame opened since reset,
  // which is the assumption of the miter in fv_path_pair.sv
  a_end_after_open :
  assert property (@(posedge i_clk) !started_r || !u_dut.u_path.i_end_good || opened_r);

endmodule
