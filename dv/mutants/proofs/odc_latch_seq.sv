// LATCH unit and sequencer as the top level connects them

module odc_latch_seq
  import odc_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic      [        MAX_LATCH-1:0]      i_latch,
    input  logic      [        MAX_LATCH-1:0][3:0] i_latch_fine,
    input  systime_t                               i_time,
    input  logic                                   i_step,
    input  reg_req_t                               i_reg_req,
    output reg_rsp_t                               o_reg_rsp,
    input  logic      [         NUM_JOBS-1:0]      i_other_req,
    input  seq_opnd_t [         NUM_JOBS-1:0]      i_other_opnd,
    output logic      [         NUM_JOBS-1:0]      o_gnt,
    output seq_res_t                               o_res,
    output logic                                   o_irq_latch0,
    output logic                                   o_irq_latch1,
    output logic                                   o_irq_latch_overrun
);

  logic      [NUM_LATCH_SLOTS-1:0] latch_req;
  seq_opnd_t [NUM_LATCH_SLOTS-1:0] latch_opnd;
  logic      [       NUM_JOBS-1:0] req;
  seq_opnd_t [       NUM_JOBS-1:0] opnd;

  // Replace the LATCH slots of the other sources by the unit's own
  always_comb begin
    req  = i_other_req;
    opnd = i_other_opnd;
    req[JOB_LATCH3:JOB_LATCH0]  = latch_req;
    opnd[JOB_LATCH3:JOB_LATCH0] = latch_opnd;
  end

  odc_seq u_seq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (req),
      .o_gnt  (o_gnt),
      .i_opnd (opnd),
      .o_res  (o_res)
  );

  odc_latch u_latch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_latch            (i_latch),
      .i_latch_fine       (i_latch_fine),
      .i_time             (i_time),
      .i_step             (i_step),
      .i_reg_req          (i_reg_req),
      .o_reg_rsp          (o_reg_rsp),
      .o_seq_req          (latch_req),
      .i_seq_gnt          (o_gnt[JOB_LATCH3:JOB_LATCH0]),
      .o_seq_opnd         (latch_opnd),
      .i_seq_res          (o_res),
      .o_irq_latch0       (o_irq_latch0),
      .o_irq_latch1       (o_irq_latch1),
      .o_irq_latch_overrun(o_irq_latch_overrun)
  );

endmodule
