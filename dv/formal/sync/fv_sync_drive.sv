// SYNC channel drive proof harness

module fv_sync_drive
  import odc_pkg::*;
#(
    parameter bit FINE_EN = 1'b0
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input systime_t             i_time,
    input logic                 i_step,
    input reg_req_t             i_reg_req,
    input logic       [    1:0] i_seq_gnt,
    input seq_res_t             i_seq_res
);

  localparam logic [1:0] MODE_SINGLE = 2'd1;
  localparam logic [2:0] TGT_NONE = 3'd0;
  localparam logic [2:0] TGT_JOB = 3'd1;
  localparam logic KIND_CHECK = 1'b0;

  // Job bookkeeping of a channel, as the channel proofs assert it
`define CHAN_INVARIANTS(chan) \
      if (chan.need_r || ((chan.req_r || chan.busy_r) && !chan.discard_r)) begin \
        assert ((chan.tgt_r == TGT_JOB) || (chan.report_r && (chan.tgt_r == TGT_NONE))); \
      end \
      if (chan.tgt_r != TGT_NONE) assert (chan.run_r && !chan.report_r); \
      if (chan.need_r) assert (chan.run_r || chan.report_r); \
      if (chan.report_r) assert (!chan.run_r); \
      if (chan.stale_r || chan.discard_r) assert (chan.req_r || chan.busy_r); \
      if (chan.req_r) assert (!chan.busy_r); \
      if (chan.need_r && (chan.req_r || chan.busy_r)) assert (chan.stale_r || chan.discard_r); \
      if (chan.report_r) assert (chan.step_check_r); \
      if (chan.fall_armed_r || chan.high_r) assert (chan.run_r); \
      if (chan.i_single && (chan.fall_armed_r || chan.high_r)) assert (chan.tgt_r == TGT_NONE);

  logic                         init_r = 1'b1;
  reg_rsp_t                     reg_rsp;
  logic      [             1:0] seq_req;
  seq_opnd_t [             1:0] seq_opnd;
  logic                         sync0;
  logic      [      CODE_W-1:0] sync0_fine;
  logic                         sync1;
  logic      [      CODE_W-1:0] sync1_fine;
  logic                         irq_sync0;
  logic                         irq_sync1;
  logic                         irq_err;
  logic                         irq_overrun;

  // Channel inputs under the names of the channel harness
  logic                         activate;
  logic                         load0;
  logic                         stop0;
  logic                         running0;
  logic                         load1;
  logic                         stop1;
  logic                         stop_keep1;
  logic                         running1;
  logic                         free1;

  odc_sync #(
      .SYNC1_EN(1'b1),
      .FINE_EN (FINE_EN)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (i_time),
      .i_step       (i_step),
      .i_reg_req    (i_reg_req),
      .o_reg_rsp    (reg_rsp),
      .o_seq_req    (seq_req),
      .i_seq_gnt    (i_seq_gnt),
      .o_seq_opnd   (seq_opnd),
      .i_seq_res    (i_seq_res),
      .o_sync0      (sync0),
      .o_sync0_fine (sync0_fine),
      .o_sync1      (sync1),
      .o_sync1_fine (sync1_fine),
      .o_irq_sync0  (irq_sync0),
      .o_irq_sync1  (irq_sync1),
      .o_irq_err    (irq_err),
      .o_irq_overrun(irq_overrun)
  );

  assign activate   = u_dut.start0;
  assign load0      = u_dut.start0;
  assign stop0      = u_dut.stop0;
  assign running0   = u_dut.run0;
  assign load1      = u_dut.load1;
  assign stop1      = u_dut.stop1;
  assign stop_keep1 = u_dut.late0 & ~u_dut.stop1;
  assign running1   = u_dut.g_sync1.u_sync1.run_r;
  assign free1      = u_dut.free1;

  // Start in reset
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Grant only a request and answer only an open job, as the sequencer does.
  // Register writes, steps and times are free.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_seq_gnt[0]) assume (seq_req[0]);
    if (i_seq_gnt[1]) assume (seq_req[1] && !i_seq_gnt[0]);
    if (i_seq_res.valid && (i_seq_res.job == JOB_SYNC0)) assume (u_dut.u_sync0.busy_r);
    if (i_seq_res.valid && (i_seq_res.job == JOB_SYNC1)) assume (u_dut.g_sync1.u_sync1.busy_r);
  end

  // The rules of the channel harness for its inputs
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      // SYNC0: an activation loads a stopped channel and nothing stops it then
      if (activate) assert (load0 && !running0 && !stop0);

      // SYNC1: an activation of a running channel stops it, a load without an
      // activation is a base load of a free channel outside a step clock
      if (activate) assert (!stop_keep1);
      if (activate && running1) assert (stop1);
      if (load1 && !running1) assert (activate);
      if (load1 && !activate) begin
        assert (!stop1 && !stop_keep1 && free1 && !i_step);
        assert (u_dut.act_mode_r != MODE_SINGLE);
      end

      // Strengthening invariants
      if (running1) assert (u_dut.sync1_on_r);
      if (u_dut.sync1_on_r && (u_dut.act_mode_r != MODE_SINGLE)) assert (running1);
      if (u_dut.act_mode_r == MODE_SINGLE) assert (!u_dut.base_valid_r);
      if (u_dut.act_mode_r == MODE_SINGLE) assert (u_dut.u_sync0.kind_r == KIND_CHECK);
      if ((u_dut.act_mode_r == MODE_SINGLE) && u_dut.u_sync0.fresh_r && u_dut.run0) begin
        assert (u_dut.first_r);
      end
      assert (!u_dut.u_sync0.report_r);
      `CHAN_INVARIANTS(u_dut.u_sync0)
      `CHAN_INVARIANTS(u_dut.g_sync1.u_sync1)
    end
  end

endmodule
