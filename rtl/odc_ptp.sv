// Otley-DC PTP time domain

module odc_ptp
  import odc_pkg::*;
#(
    parameter bit PTP_EN = 1'b1,
    parameter int NUM_LATCH = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  reg_req_t                    i_reg_req,
    output reg_rsp_t                    o_reg_rsp,
    input  systime_t                    i_time,
    input  logic                        i_step,
    input  logic                        i_sync0_rise,
    input  pair_arm_t                   i_pair_arm,
    input  time_stage_t                 i_ptp_stage,
    output systime_t                    o_ptp_time,
    output logic                        o_ptp_step,
    output logic        [MAX_LATCH-1:0] o_latch_ptp,
    output logic                        o_pair_dg,
    output logic                        o_irq_pair
);

  localparam int WORD_W = 32;
  localparam int GROUP_W = 9;
  localparam int STRB_W = WORD_W / 8;
  localparam logic [MAX_LATCH-1:0] LATCH_BUILT = MAX_LATCH'((1 << NUM_LATCH) - 1);

  // Register groups of 8 bytes
  localparam logic [GROUP_W-1:0] GRP_CTRL = REG_PTP_CTRL[11:3];
  localparam logic [GROUP_W-1:0] GRP_TIME = REG_PTP_TIME_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_TIME_FRAC = REG_PTP_TIME_FRAC[11:3];
  localparam logic [GROUP_W-1:0] GRP_PAIR_STATUS = REG_PAIR_STATUS[11:3];
  localparam logic [GROUP_W-1:0] GRP_PAIR_SYS = REG_PAIR_SYS_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_PAIR_PTP = REG_PAIR_PTP_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_PAIR_FRAC = REG_PAIR_FRAC[11:3];

  // PTP_CTRL layout
  typedef struct packed {
    logic [WORD_W-9-1:0]    spare_high;
    logic                   pair_dg;
    logic [8-MAX_LATCH-1:0] spare_low;
    logic [MAX_LATCH-1:0]   latch_ptp;
  } ptp_ctrl_t;

  // PAIR_STATUS layout
  typedef struct packed {
    logic [WORD_W-5-1:0] spare;
    logic                trigger;
    logic                mode;
    logic                stale;
    logic                valid;
    logic                armed;
  } pair_status_t;

  // Register decode
  logic [GROUP_W-1:0] group;
  logic               host_write;
  logic               host_read;
  logic               ctrl_word;
  logic               trim_word;
  logic               arm_word;
  logic               time_lo_word;

  // Answer every mapped word, whether or not the domain is built
  assign group = i_reg_req.addr[11:3];

  always_comb begin
    case (i_reg_req.addr)
      REG_PTP_CTRL[11:2],
      REG_PTP_TRIM[11:2],
      REG_PTP_TIME_LO[11:2],
      REG_PTP_TIME_HI[11:2],
      REG_PTP_TIME_FRAC[11:2],
      REG_PTP_LOAD_LO[11:2],
      REG_PTP_LOAD_HI[11:2],
      REG_PTP_STEP_LO[11:2],
      REG_PTP_STEP_HI[11:2],
      REG_PAIR_STATUS[11:2],
      REG_PAIR_ARM[11:2],
      REG_PAIR_SYS_LO[11:2],
      REG_PAIR_SYS_HI[11:2],
      REG_PAIR_PTP_LO[11:2],
      REG_PAIR_PTP_HI[11:2],
      REG_PAIR_FRAC[11:2]:
      o_reg_rsp.hit = 1'b1;
      default: o_reg_rsp.hit = 1'b0;
    endcase
  end

  // Decode host accesses, datagrams write nothing here
  assign host_write = i_reg_req.wr & ~i_reg_req.dg;
  assign host_read = i_reg_req.rd & ~i_reg_req.dg;
  assign ctrl_word = i_reg_req.addr == REG_PTP_CTRL[11:2];
  assign trim_word = i_reg_req.addr == REG_PTP_TRIM[11:2];
  assign arm_word = i_reg_req.addr == REG_PAIR_ARM[11:2];
  assign time_lo_word = i_reg_req.addr == REG_PTP_TIME_LO[11:2];

  if (PTP_EN) begin : g_ptp
    ptp_ctrl_t                 ctrl_r;
    ptp_ctrl_t                 ctrl_written;
    logic signed  [TRIM_W-1:0] trim_written;
    logic signed  [TRIM_W-1:0] trim_held;
    logic signed  [TRIM_W-1:0] trim_nxt;
    logic         [FRAC_W-1:0] frac_store_r;
    logic                      frac_stored_r;
    systime_t                  ptp_time;
    logic                      ptp_step;
    pair_status_t              pair_status;
    ts_t                       pair_sys;
    ts_t                       pair_ptp;
    logic                      pair_taken;
    logic                      pair_dg;

    // Write PTP_CTRL, each field with its own byte
    assign ctrl_written = ptp_ctrl_t'(i_reg_req.wdata[WORD_W-1:0]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctrl_r <= '0;
      end else begin
        if (host_write && ctrl_word && i_reg_req.wstrb[0]) begin
          ctrl_r.latch_ptp <= ctrl_written.latch_ptp & LATCH_BUILT;
        end
        if (host_write && ctrl_word && i_reg_req.wstrb[1]) begin
          ctrl_r.pair_dg <= ctrl_written.pair_dg;
        end
      end
    end

    assign pair_dg = ctrl_r.pair_dg;

    // Spare bits of a PTP_CTRL write are dropped
    logic unused_ctrl;

    assign unused_ctrl  = ^{ctrl_written.spare_high, ctrl_written.spare_low};

    // Saturate a written trim before it is registered as the increment
    // The counter holds the trim as its increment register, so the compare
    // sits in front of that register and never on the tick adders.
    assign trim_written = $signed(i_reg_req.wdata[2*WORD_W-1:WORD_W]);

    always_comb begin
      trim_nxt = trim_held;
      if (host_write && trim_word && |i_reg_req.wstrb[2*STRB_W-1:STRB_W]) begin
        if (trim_written > TRIM_CLAMP_MAX) begin
          trim_nxt = TRIM_W'(TRIM_CLAMP_MAX);
        end else if (trim_written < -TRIM_CLAMP_MAX) begin
          trim_nxt = -TRIM_W'(TRIM_CLAMP_MAX);
        end else begin
          trim_nxt = trim_written;
        end
      end
    end

    // Count PTP time, with loads and steps staged by the time base
    odc_time_counter u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_stage(i_ptp_stage),
        .i_trim (trim_nxt),
        .o_time (ptp_time),
        .o_step (ptp_step),
        .o_trim (trim_held)
    );

    // Store the fraction at a host read of the low word
    // Only the flag is reset, and the store reads zero until the first read.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        frac_stored_r <= 1'b0;
      end else if (host_read && time_lo_word) begin
        frac_stored_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (host_read && time_lo_word) begin
        frac_store_r <= ptp_time.frac;
      end
    end

    // Take time pairs
    odc_ptp_pair u_pair (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_host_arm  (host_write & arm_word & i_reg_req.wstrb[STRB_W]),
        .i_host_mode (i_reg_req.wdata[WORD_W]),
        .i_dg_arm    (i_pair_arm),
        .i_pair_dg   (pair_dg),
        .i_sys_time  (i_time),
        .i_ptp_time  (ptp_time),
        .i_sys_step  (i_step),
        .i_ptp_step  (ptp_step),
        .i_sync0_rise(i_sync0_rise),
        .o_armed     (pair_status.armed),
        .o_valid     (pair_status.valid),
        .o_stale     (pair_status.stale),
        .o_mode      (pair_status.mode),
        .o_trigger   (pair_status.trigger),
        .o_taken     (pair_taken),
        .o_sys       (pair_sys),
        .o_ptp       (pair_ptp),
        .o_irq_pair  (o_irq_pair)
    );

    assign pair_status.spare = '0;

    // Answer register reads
    always_comb begin
      case (group)
        GRP_CTRL: o_reg_rsp.rdata = {trim_held, WORD_W'(ctrl_r)};
        GRP_TIME: o_reg_rsp.rdata = ptp_time.ns;
        GRP_TIME_FRAC: begin
          if (i_reg_req.dg) begin
            o_reg_rsp.rdata = {{WORD_W{1'b0}}, ptp_time.frac};
          end else begin
            o_reg_rsp.rdata = frac_stored_r ? {{WORD_W{1'b0}}, frac_store_r} : '0;
          end
        end
        GRP_PAIR_STATUS: o_reg_rsp.rdata = {{WORD_W{1'b0}}, pair_status};
        GRP_PAIR_SYS: o_reg_rsp.rdata = pair_taken ? pair_sys[TS_W-1:TS_FRAC_W] : '0;
        GRP_PAIR_PTP: o_reg_rsp.rdata = pair_taken ? pair_ptp[TS_W-1:TS_FRAC_W] : '0;
        GRP_PAIR_FRAC: begin
          o_reg_rsp.rdata = '0;
          if (pair_taken) begin
            o_reg_rsp.rdata[2*TS_FRAC_W-1:0] = {pair_ptp[TS_FRAC_W-1:0], pair_sys[TS_FRAC_W-1:0]};
          end
        end
        default: o_reg_rsp.rdata = '0;
      endcase
    end

    assign o_ptp_time  = ptp_time;
    assign o_ptp_step  = ptp_step;
    assign o_latch_ptp = ctrl_r.latch_ptp;
    assign o_pair_dg   = pair_dg;

`ifndef SYNTHESIS
    // verilator coverage_off
    a_ctrl_spare_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_r.spare_high == '0 && ctrl_r.spare_low == '0
        && (ctrl_r.latch_ptp & ~LATCH_BUILT) == '0);

    a_trim_held_in_clamp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (trim_held <= TRIM_CLAMP_MAX) && (trim_held >= -TRIM_CLAMP_MAX));
    // verilator coverage_on
`endif
  end else begin : g_none
    logic unused_inputs;

    // Keep every word mapped, reading zero and ignoring writes
    assign o_reg_rsp.rdata = '0;
    assign o_ptp_time = '0;
    assign o_ptp_step = 1'b0;
    assign o_latch_ptp = '0;
    assign o_pair_dg = 1'b0;
    assign o_irq_pair = 1'b0;

    assign unused_inputs = ^{
      i_clk,
      i_rst_n,
      i_reg_req,
      i_time,
      i_step,
      i_sync0_rise,
      i_pair_arm,
      i_ptp_stage,
      group,
      host_write,
      host_read,
      ctrl_word,
      trim_word,
      arm_word,
      time_lo_word
    };
  end

`ifndef SYNTHESIS
  // verilator coverage_off
  // Keep the removed domain quiet
  a_absent_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTP_EN || (o_reg_rsp.rdata == '0 && !o_ptp_step && o_latch_ptp == '0 && !o_pair_dg
      && !o_irq_pair));
  // verilator coverage_on
`endif

endmodule
