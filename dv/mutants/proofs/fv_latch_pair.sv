// LATCH unit of rtl/ against the unchanged one of orig/

module fv_latch_pair
  import odc_pkg::*;
#(
    parameter int NUM_LATCH = 2,
    parameter bit FINE_EN   = 1'b1,
    parameter bit PTP_EN    = 1'b1
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic     [      MAX_LATCH-1:0]             i_latch,
    input logic     [      MAX_LATCH-1:0][CODE_W-1:0] i_latch_fine,
    input systime_t                                   i_time,
    input logic                                       i_step,
    input systime_t                                   i_ptp_time,
    input logic                                       i_ptp_step,
    input logic     [      MAX_LATCH-1:0]             i_latch_ptp,
    input reg_req_t                                   i_reg_req,
    input logic     [NUM_LATCH_SLOTS-1:0]             i_seq_gnt,
    input seq_res_t                                   i_seq_res
);

  reg_rsp_t                        rsp       [2];
  logic      [NUM_LATCH_SLOTS-1:0] req       [2];
  seq_opnd_t [NUM_LATCH_SLOTS-1:0] opnd      [2];
  logic                            irq_latch0[2];
  logic                            irq_latch1[2];
  logic                            irq_over  [2];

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

  // Track the open job of every slot, as the sequencer proof does
  logic [NUM_LATCH_SLOTS-1:0] res_hit;
  logic [NUM_LATCH_SLOTS-1:0] done;
  logic [NUM_LATCH_SLOTS-1:0] open_r;
  logic [NUM_LATCH_SLOTS-1:0] held_r;

  always_comb begin
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
      res_hit[s] = i_seq_res.valid && i_seq_res.job == job_e'(int'(JOB_LATCH0) + s);
    end
  end

  assign done = i_seq_res.last ? res_hit : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      held_r <= '0;
    end else begin
      open_r <= (open_r | i_seq_gnt) & ~done;
      held_r <= req[0] & ~i_seq_gnt;
    end
  end

  // Grant and answer as the sequencer does. Results are limited to open jobs,
  // because a free result lands a job that no capture started and copies the
  // reset domain into LATCH_STATUS. The sequencer schedule proof shows these
  // three (a_gnt_req, a_reset_quiet, a_res_granted) for sources that keep the
  // rules checked below.
  always_comb begin
    assume ((i_seq_gnt & ~req[0]) == '0);
    if (!i_rst_n) begin
      assume (i_seq_gnt == '0 && !i_seq_res.valid);
    end
    assume ((res_hit & ~open_r) == '0);
  end

  // Keep the source rules of the sequencer proof in the copy of rtl/
  a_src_held :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (held_r & ~req[0]) == '0);
  a_src_one_job :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || (req[0] & open_r) == '0);

  // Compare the operands of every slot with a job in flight, because raw
  // time and code have no reset
  logic [NUM_LATCH_SLOTS-1:0] opnd_equal;

  always_comb begin
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
      opnd_equal[s] = !(req[0][s] || open_r[s]) || opnd[0][s] == opnd[1][s];
    end
  end

  // Compare the outputs from the clock after the first reset clock
  a_rsp_equal :
  assert property (@(posedge i_clk) !started_r || rsp[0] == rsp[1]);
  a_req_equal :
  assert property (@(posedge i_clk) !started_r || req[0] == req[1]);
  a_irq_equal :
  assert property (@(posedge i_clk) !started_r || (irq_latch0[0] == irq_latch0[1] &&
                   irq_latch1[0] == irq_latch1[1] && irq_over[0] == irq_over[1]));
  a_opnd_equal :
  assert property (@(posedge i_clk) !started_r || &opnd_equal);

endmodule

config fv_latch_pair_cfg;
  design work.fv_latch_pair;
  instance fv_latch_pair.u_orig liblist orig;
endconfig
