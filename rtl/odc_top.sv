// Otley-DC top level

module odc_top
  import odc_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter bit SYNC1_EN = 1'b1,
    parameter int NUM_LATCH = 2,
    parameter bit FINE_EN = 1'b1,
    parameter bit HOLDOVER_EN = 1'b1,
    parameter bit LOOP_DIFF_EN = 1'b1,
    parameter bit GBE_EN = 1'b1,
    parameter bit RING_EN = 1'b1,
    parameter bit PTP_EN = 1'b1,
    parameter logic [31:0] FWD_DEFAULT = 32'h0000_0000,
    parameter logic [31:0] RFWD_DEFAULT = 32'h0000_0000
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_psel,
    input  logic                                 i_penable,
    input  logic                                 i_pwrite,
    input  logic [         11:0]                 i_paddr,
    input  logic [         31:0]                 i_pwdata,
    input  logic [          3:0]                 i_pstrb,
    input  logic [          2:0]                 i_pprot,
    output logic [         31:0]                 o_prdata,
    output logic                                 o_pready,
    output logic                                 o_pslverr,
    output logic                                 o_irq,
    input  logic [MAX_PORTS-1:0]                 i_sof_valid,
    input  logic [MAX_PORTS-1:0]                 i_sof_gbe,
    input  logic [MAX_PORTS-1:0][SOF_CODE_W-1:0] i_sof_phase,
    input  logic [MAX_PORTS-1:0]                 i_link,
    input  logic                                 i_dg_valid,
    input  logic [         11:0]                 i_dg_addr,
    input  logic                                 i_dg_read,
    input  logic                                 i_dg_write,
    input  logic [          7:0]                 i_dg_wdata,
    output logic [          7:0]                 o_dg_rdata,
    output logic                                 o_dg_rvalid,
    input  logic                                 i_dg_frame_end,
    input  logic                                 i_dg_frame_ok,
    input  logic                                 i_dg_frame_circ,
    output logic                                 o_sync0,
    output logic [   CODE_W-1:0]                 o_sync0_fine,
    output logic                                 o_sync1,
    output logic [   CODE_W-1:0]                 o_sync1_fine,
    input  logic [MAX_LATCH-1:0]                 i_latch,
    input  logic [MAX_LATCH-1:0][    CODE_W-1:0] i_latch_fine
);

  // Shared register path
  reg_req_t                     reg_req;
  reg_rsp_t    [NUM_SLAVES-1:0] reg_rsp;
  reg_req_t                     dg_reg_req;
  logic        [          63:0] dg_reg_rdata;
  ctrl_t                        ctrl;

  // Time and steps
  systime_t                     sys_time;
  logic                         time_step;
  logic signed [    TRIM_W-1:0] trim;

  // Sequencer
  logic        [  NUM_JOBS-1:0] seq_req;
  logic        [  NUM_JOBS-1:0] seq_gnt;
  seq_opnd_t   [  NUM_JOBS-1:0] seq_opnd;
  seq_res_t                     seq_res;

  // Datagram engine to ports
  logic        [          31:0] delay;
  logic        [      NS_W-1:0] offset;
  logic                         tdiff_valid;
  logic        [          31:0] tdiff;

  // Ring orientation, link and speed state to the datagram engine
  logic        [ MAX_PORTS-1:0] rev_active;
  logic        [ MAX_PORTS-1:0] port_speed;
  logic                         stale_event;
  logic                         arm_start;

  // Interrupt events
  logic        [   NUM_IRQ-1:0] irq_event;
  logic                         sync0_rise;

  // PTP domain
  systime_t                     ptp_time;
  logic                         ptp_step;
  logic        [ MAX_LATCH-1:0] latch_ptp;
  logic                         pair_dg;
  pair_arm_t                    pair_arm;
  time_stage_t                  ptp_stage;

  // Host interface
  odc_regs #(
      .NUM_PORTS   (NUM_PORTS),
      .SYNC1_EN    (SYNC1_EN),
      .NUM_LATCH   (NUM_LATCH),
      .FINE_EN     (FINE_EN),
      .HOLDOVER_EN (HOLDOVER_EN),
      .LOOP_DIFF_EN(LOOP_DIFF_EN),
      .GBE_EN      (GBE_EN),
      .RING_EN     (RING_EN),
      .PTP_EN      (PTP_EN)
  ) u_regs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .i_dg_req   (dg_reg_req),
      .o_dg_rdata (dg_reg_rdata),
      .o_reg_req  (reg_req),
      .i_reg_rsp  (reg_rsp),
      .i_time     (sys_time),
      .i_irq_event(irq_event),
      .o_ctrl     (ctrl),
      .o_irq      (o_irq)
  );

  // Time base
  odc_timebase #(
      .PTP_EN(PTP_EN)
  ) u_timebase (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_reg_req  (reg_req),
      .o_reg_rsp  (reg_rsp[SLV_TIMEBASE]),
      .i_trim     (trim),
      .i_offset   (offset),
      .o_time     (sys_time),
      .o_step     (time_step),
      .o_ptp_stage(ptp_stage)
  );

  // Arithmetic sequencer
  odc_seq #(
      .GBE_EN (GBE_EN),
      .RING_EN(RING_EN)
  ) u_seq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (seq_req),
      .o_gnt  (seq_gnt),
      .i_opnd (seq_opnd),
      .o_res  (seq_res)
  );

  // Port receive latches
  odc_port_latch #(
      .NUM_PORTS   (NUM_PORTS),
      .LOOP_DIFF_EN(LOOP_DIFF_EN),
      .GBE_EN      (GBE_EN),
      .RING_EN     (RING_EN),
      .FWD_DEFAULT (FWD_DEFAULT),
      .RFWD_DEFAULT(RFWD_DEFAULT)
  ) u_port_latch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sof_valid  (i_sof_valid),
      .i_sof_gbe    (i_sof_gbe),
      .i_sof_phase  (i_sof_phase),
      .i_link       (i_link),
      .i_time       (sys_time),
      .i_step       (time_step),
      .i_delay      (delay),
      .i_offset     (offset),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp[SLV_PORT]),
      .o_seq_req    (seq_req[JOB_PORT3:JOB_FRAME]),
      .i_seq_gnt    (seq_gnt[JOB_PORT3:JOB_FRAME]),
      .o_seq_opnd   (seq_opnd[JOB_PORT3:JOB_FRAME]),
      .i_seq_res    (seq_res),
      .o_rev        (rev_active),
      .o_port_speed (port_speed),
      .o_stale_event(stale_event),
      .o_arm_start  (arm_start),
      .o_irq_rx_done(irq_event[IRQ_RX_DONE]),
      .o_irq_speed  (irq_event[IRQ_SPEED]),
      .o_irq_link   (irq_event[IRQ_LINK])
  );

  // Time-datagram engine
  odc_dgram #(
      .GBE_EN (GBE_EN),
      .RING_EN(RING_EN),
      .PTP_EN (PTP_EN)
  ) u_dgram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sof          (i_sof_valid[0]),
      .i_sof_gbe      (i_sof_gbe[0]),
      .i_dg_valid     (i_dg_valid),
      .i_dg_addr      (i_dg_addr),
      .i_dg_read      (i_dg_read),
      .i_dg_write     (i_dg_write),
      .i_dg_wdata     (i_dg_wdata),
      .o_dg_rdata     (o_dg_rdata),
      .o_dg_rvalid    (o_dg_rvalid),
      .i_dg_frame_end (i_dg_frame_end),
      .i_dg_frame_ok  (i_dg_frame_ok),
      .i_dg_frame_circ(i_dg_frame_circ),
      .i_rev          (rev_active),
      .i_port_speed   (port_speed),
      .i_stale_event  (stale_event),
      .i_arm_start    (arm_start),
      .i_ctrl         (ctrl),
      .i_step         (time_step),
      .i_reg_req      (reg_req),
      .o_reg_rsp      (reg_rsp[SLV_DGRAM]),
      .o_dg_req       (dg_reg_req),
      .i_dg_rdata     (dg_reg_rdata),
      .o_seq_req      (seq_req[JOB_TDIFF]),
      .i_seq_gnt      (seq_gnt[JOB_TDIFF]),
      .o_seq_opnd     (seq_opnd[JOB_TDIFF]),
      .i_seq_res      (seq_res),
      .o_delay        (delay),
      .o_offset       (offset),
      .o_tdiff_valid  (tdiff_valid),
      .o_tdiff        (tdiff),
      .o_irq_tdiff    (irq_event[IRQ_TIME_DIFF]),
      .o_irq_err      (irq_event[IRQ_DG_ERR]),
      .i_pair_dg      (pair_dg),
      .o_pair_arm     (pair_arm)
  );

  // SYNC generator
  odc_sync #(
      .SYNC1_EN(SYNC1_EN),
      .FINE_EN (FINE_EN)
  ) u_sync (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (sys_time),
      .i_step       (time_step),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp[SLV_SYNC]),
      .o_seq_req    (seq_req[JOB_SYNC1:JOB_SYNC0]),
      .i_seq_gnt    (seq_gnt[JOB_SYNC1:JOB_SYNC0]),
      .o_seq_opnd   (seq_opnd[JOB_SYNC1:JOB_SYNC0]),
      .i_seq_res    (seq_res),
      .o_sync0      (o_sync0),
      .o_sync0_fine (o_sync0_fine),
      .o_sync1      (o_sync1),
      .o_sync1_fine (o_sync1_fine),
      .o_irq_sync0  (sync0_rise),
      .o_irq_sync1  (irq_event[IRQ_SYNC1]),
      .o_irq_err    (irq_event[IRQ_SYNC_ERR]),
      .o_irq_overrun(irq_event[IRQ_SYNC_OVERRUN])
  );

  // Lock and holdover monitor
  servo_cmd_t  servo_cmd;
  servo_stat_t servo_stat;

  odc_monitor #(
      .HOLDOVER_EN(HOLDOVER_EN)
  ) u_monitor (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_reg_req        (reg_req),
      .o_reg_rsp        (reg_rsp[SLV_SERVO]),
      .i_ctrl           (ctrl),
      .i_step           (time_step),
      .i_tdiff_valid    (tdiff_valid),
      .i_tdiff          (tdiff),
      .o_servo_cmd      (servo_cmd),
      .i_servo_stat     (servo_stat),
      .o_irq_lock       (irq_event[IRQ_LOCK]),
      .o_irq_phase_alarm(irq_event[IRQ_PHASE_ALARM]),
      .o_irq_freq_alarm (irq_event[IRQ_FREQ_ALARM]),
      .o_irq_ref_lost   (irq_event[IRQ_REF_LOST])
  );

  // Drift servo
  odc_servo u_servo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_servo_cmd (servo_cmd),
      .o_servo_stat(servo_stat),
      .o_trim      (trim)
  );

  // LATCH unit
  odc_latch #(
      .NUM_LATCH(NUM_LATCH),
      .FINE_EN  (FINE_EN),
      .PTP_EN   (PTP_EN)
  ) u_latch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_latch            (i_latch),
      .i_latch_fine       (i_latch_fine),
      .i_time             (sys_time),
      .i_step             (time_step),
      .i_reg_req          (reg_req),
      .o_reg_rsp          (reg_rsp[SLV_LATCH]),
      .o_seq_req          (seq_req[JOB_LATCH3:JOB_LATCH0]),
      .i_seq_gnt          (seq_gnt[JOB_LATCH3:JOB_LATCH0]),
      .o_seq_opnd         (seq_opnd[JOB_LATCH3:JOB_LATCH0]),
      .i_seq_res          (seq_res),
      .o_irq_latch0       (irq_event[IRQ_LATCH0]),
      .o_irq_latch1       (irq_event[IRQ_LATCH1]),
      .o_irq_latch_overrun(irq_event[IRQ_LATCH_OVERRUN]),
      .i_ptp_time         (ptp_time),
      .i_ptp_step         (ptp_step),
      .i_latch_ptp        (latch_ptp)
  );

  // PTP time domain
  odc_ptp #(
      .PTP_EN   (PTP_EN),
      .NUM_LATCH(NUM_LATCH)
  ) u_ptp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_reg_req   (reg_req),
      .o_reg_rsp   (reg_rsp[SLV_PTP]),
      .i_time      (sys_time),
      .i_step      (time_step),
      .i_sync0_rise(sync0_rise),
      .i_pair_arm  (pair_arm),
      .i_ptp_stage (ptp_stage),
      .o_ptp_time  (ptp_time),
      .o_ptp_step  (ptp_step),
      .o_latch_ptp (latch_ptp),
      .o_pair_dg   (pair_dg),
      .o_irq_pair  (irq_event[IRQ_PAIR])
  );

  // Step and SYNC0 rise events
  assign irq_event[IRQ_STEP]  = time_step;
  assign irq_event[IRQ_SYNC0] = sync0_rise;

`ifndef SYNTHESIS
  // verilator coverage_off

  // Register map has one owner per address
  logic [NUM_SLAVES-1:0] sva_hits;
  for (genvar slave = 0; slave < NUM_SLAVES; slave++) begin : g_sva_hits
    assign sva_hits[slave] = reg_rsp[slave].hit;
  end
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sva_hits));

  // verilator coverage_on
`endif

endmodule
