// LATCH unit of rtl/ against the unchanged one of orig/, for the proof of a
// mutant on its operand line
//
// Both copies share every input. They must answer the register path, request
// jobs and raise interrupts alike in every clock, and while a slot requests,
// present the same fields that a LATCH job reads (a and the low CODE_W bits of
// code). The other operand bits are not compared: fv_seq_latch_opnd.sv shows
// that the sequencer does not read them, nor any operand bit of a slot that
// does not request. The configuration at the end takes the copy u_orig from
// the library orig (fv_latch_opnd.map).

module fv_latch_opnd
  import odc_pkg::*;
#(
    parameter int NUM_LATCH = 2,
    parameter bit FINE_EN   = 1'b1,
    parameter bit PTP_EN    = 1'b1
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic     [MAX_LATCH-1:0]           i_latch,
    input logic     [MAX_LATCH-1:0][CODE_W-1:0] i_latch_fine,
    input systime_t                           i_time,
    input logic                               i_step,
    input systime_t                           i_ptp_time,
    input logic                               i_ptp_step,
    input logic     [MAX_LATCH-1:0]           i_latch_ptp,
    input reg_req_t                           i_reg_req,
    input logic     [NUM_LATCH_SLOTS-1:0]     i_seq_gnt,
    input seq_res_t                           i_seq_res
);

  reg_rsp_t                             rsp       [2];
  logic      [NUM_LATCH_SLOTS-1:0]      req       [2];
  seq_opnd_t [NUM_LATCH_SLOTS-1:0]      opnd      [2];
  logic                                 irq_latch0[2];
  logic                                 irq_latch1[2];
  logic                                 irq_over  [2];

  odc_latch #(
      .NUM_LATCH(NUM_LATCH),
      .FINE_EN  (FINE_EN),
      .PTP_EN   (PTP_EN)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_latch            (i_latch),
      .i_latch_fine       (i_latch_fine),
      .i_time             (i_time),
      .i_step             (i_step),
      .i_ptp_time         (i_ptp_time),
      .i_ptp_step         (i_ptp_step),
      .i_latch_ptp        (i_latch_ptp),
      .i_reg_req          (i_reg_req),
      .o_reg_rsp          (rsp[0]),
      .o_seq_req          (req[0]),
      .i_seq_gnt          (i_seq_gnt),
      .o_seq_opnd         (opnd[0]),
      .i_seq_res          (i_seq_res),
      .o_irq_latch0       (irq_latch0[0]),
      .o_irq_latch1       (irq_latch1[0]),
      .o_irq_latch_overrun(irq_over[0])
  );

  odc_latch #(
      .NUM_LATCH(NUM_LATCH),
      .FINE_EN  (FINE_EN),
      .PTP_EN   (PTP_EN)
  ) u_orig (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_latch            (i_latch),
      .i_latch_fine       (i_latch_fine),
      .i_time             (i_time),
      .i_step             (i_step),
      .i_ptp_time         (i_ptp_time),
      .i_ptp_step         (i_ptp_step),
      .i_latch_ptp        (i_latch_ptp),
      .i_reg_req          (i_reg_req),
      .o_reg_rsp          (rsp[1]),
      .o_seq_req          (req[1]),
      .i_seq_gnt          (i_seq_gnt),
      .o_seq_opnd         (opnd[1]),
      .i_seq_res          (i_seq_res),
      .o_irq_latch0       (irq_latch0[1]),
      .o_irq_latch1       (irq_latch1[1]),
      .o_irq_latch_overrun(irq_over[1])
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // The read fields of every requesting slot
  logic [NUM_LATCH_SLOTS-1:0] read_equal;

  always_comb begin
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
      read_equal[s] = !req[0][s] || (opnd[0][s].a == opnd[1][s].a &&
          opnd[0][s].code[CODE_W-1:0] == opnd[1][s].code[CODE_W-1:0]);
    end
  end

  // From the clock after the first reset clock, which leaves the copies alike
  // but for the registers without reset
  a_rsp_equal :
  assert property (@(posedge i_clk) !started_r || rsp[0] == rsp[1]);
  a_req_equal :
  assert property (@(posedge i_clk) !started_r || req[0] == req[1]);
  a_irq_equal :
  assert property (@(posedge i_clk) !started_r || (irq_latch0[0] == irq_latch0[1] &&
                   irq_latch1[0] == irq_latch1[1] && irq_over[0] == irq_over[1]));
  a_read_equal :
  assert property (@(posedge i_clk) !started_r || &read_equal);

endmodule

config fv_latch_opnd_cfg;
  design work.fv_latch_opnd;
  instance fv_latch_opnd.u_orig liblist orig;
endconfig
