// Otley-DC LATCH unit

module odc_latch
  import odc_pkg::*;
#(
    parameter int NUM_LATCH = 2,
    parameter bit FINE_EN   = 1'b1,
    parameter bit PTP_EN    = 1'b1
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic      [      MAX_LATCH-1:0]             i_latch,
    input  logic      [      MAX_LATCH-1:0][CODE_W-1:0] i_latch_fine,
    input  systime_t                                    i_time,
    input  logic                                        i_step,
    input  systime_t                                    i_ptp_time,
    input  logic                                        i_ptp_step,
    input  logic      [      MAX_LATCH-1:0]             i_latch_ptp,
    input  reg_req_t                                    i_reg_req,
    output reg_rsp_t                                    o_reg_rsp,
    output logic      [NUM_LATCH_SLOTS-1:0]             o_seq_req,
    input  logic      [NUM_LATCH_SLOTS-1:0]             i_seq_gnt,
    output seq_opnd_t [NUM_LATCH_SLOTS-1:0]             o_seq_opnd,
    input  seq_res_t                                    i_seq_res,
    output logic                                        o_irq_latch0,
    output logic                                        o_irq_latch1,
    output logic                                        o_irq_latch_overrun
);

  localparam int SLOTS = NUM_LATCH_SLOTS;
  localparam int BUILT_SLOTS = 2 * NUM_LATCH;
  localparam int WORD_W = 32;

  // Code taken for every edge when the converters are not built
  localparam logic [CODE_W-1:0] MID_CODE = CODE_W'(8);

  // Register groups of 8 bytes
  localparam logic [11:3] GRP_CTRL = REG_LATCH_CTRL[11:3];
  localparam logic [11:3] GRP_RISE0 = REG_LATCH0_RISE_LO[11:3];
  localparam logic [11:3] GRP_FALL0 = REG_LATCH0_FALL_LO[11:3];
  localparam logic [11:3] GRP_RISE1 = REG_LATCH1_RISE_LO[11:3];
  localparam logic [11:3] GRP_FALL1 = REG_LATCH1_FALL_LO[11:3];
  localparam logic [11:3] GRP_FRAC = REG_LATCH_FRAC[11:3];

  // LATCH_CTRL and LATCH_STATUS fields, and the group bytes that write them
  localparam int CTRL_CONT = 0;
  localparam int CTRL_ARM = 8;
  localparam int BYTE_CONT = 0;
  localparam int BYTE_ARM = 1;
  localparam int BYTE_STATUS = 4;
  localparam int ST_NEW = 0;
  localparam int ST_OVERRUN = 4;
  localparam int ST_ARMED = 8;
  localparam int ST_STEPPED = 12;
  localparam int ST_DOMAIN = 16;

  // Input and slot state, zero for an input that is not built
  logic [MAX_LATCH-1:0]           level;
  logic [MAX_LATCH-1:0]           cont;
  logic [MAX_LATCH-1:0]           irq_new;
  logic [    SLOTS-1:0]           armed;
  logic [    SLOTS-1:0]           requested;
  logic [    SLOTS-1:0]           landed;
  logic [    SLOTS-1:0]           dropped;
  logic [    SLOTS-1:0][TS_W-1:0] stamp;
  logic [    SLOTS-1:0]           fresh;
  logic [    SLOTS-1:0]           overrun;
  logic [    SLOTS-1:0]           stepped;
  logic [    SLOTS-1:0]           slot_domain;
  logic [    SLOTS-1:0]           domain;
  logic                           irq_overrun_r;

  // Register access decode
  logic [         11:3]           group;
  logic                           ctrl_write;
  logic                           status_write;
  logic [   WORD_W-1:0]           status_wdata;
  assign group = i_reg_req.addr[11:3];
  assign ctrl_write = i_reg_req.wr && (group == GRP_CTRL);
  assign status_write = ctrl_write && i_reg_req.wstrb[BYTE_STATUS];
  assign status_wdata = i_reg_req.wdata[2*WORD_W-1:WORD_W];

  // Build the inputs
  for (genvar n = 0; n < MAX_LATCH; n++) begin : g_input
    if (n < NUM_LATCH) begin : g_built
      logic level_r;
      logic cont_r;
      logic irq_new_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          level_r   <= 1'b0;
          cont_r    <= 1'b0;
          irq_new_r <= 1'b0;
        end else begin
          level_r   <= i_latch[n];
          irq_new_r <= landed[2*n] || landed[2*n+1];
          if (ctrl_write && i_reg_req.wstrb[BYTE_CONT]) cont_r <= i_reg_req.wdata[CTRL_CONT+n];
        end
      end

      assign level[n]   = level_r;
      assign cont[n]    = cont_r;
      assign irq_new[n] = irq_new_r;
    end else begin : g_absent
      assign level[n]   = 1'b0;
      assign cont[n]    = 1'b0;
      assign irq_new[n] = 1'b0;
    end
  end

  // Build the slots, slot 2n rising and 2n + 1 falling of input n
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    localparam int IN = s / 2;
    localparam bit RISING = (s % 2) == 0;

    if (s < BUILT_SLOTS) begin : g_built
      logic              edge_now;
      logic              land;
      logic              arm_write;
      logic              busy;
      logic              take;
      logic              capture;
      logic              use_arm;
      logic              edge_ptp;
      logic              held_ptp;
      logic              step_now;
      logic              armed_r;
      logic              req_r;
      logic              conv_r;
      logic              step_seen_r;
      logic [  TS_W-1:0] raw_r;
      logic [CODE_W-1:0] code_r;
      logic [  TS_W-1:0] ts_r;
      logic              new_r;
      logic              overrun_r;
      logic              stepped_r;

      // Take, capture or drop an edge of this clock
      assign edge_now = (i_latch[IN] != level[IN]) && (i_latch[IN] == RISING);
      assign land = i_seq_res.valid && i_seq_res.last
          && (i_seq_res.job == job_e'(int'(JOB_LATCH0) + s));
      assign arm_write = ctrl_write && i_reg_req.wstrb[BYTE_ARM] && i_reg_req.wdata[CTRL_ARM+IN];
      assign busy = req_r || (conv_r && !land);
      assign take = edge_now && (cont[IN] || armed_r);
      assign capture = take && !busy;
      assign use_arm = take && !cont[IN];

      // Keep the domain of the capture with its raw time
      if (PTP_EN) begin : g_domain
        logic domain_r;
        logic ts_domain_r;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            domain_r    <= 1'b0;
            ts_domain_r <= 1'b0;
          end else begin
            if (capture) domain_r <= i_latch_ptp[IN];
            if (land) ts_domain_r <= domain_r;
          end
        end

        assign edge_ptp  = i_latch_ptp[IN];
        assign held_ptp  = domain_r;
        assign domain[s] = ts_domain_r;

`ifndef SYNTHESIS
        // verilator coverage_off
        // Copies from the clock before, for the hold checks
        logic sva_domain_prev_r;
        logic sva_ts_domain_prev_r;
        logic sva_no_capture_r;
        logic sva_no_land_r;
        logic sva_land_r;

        always_ff @(posedge i_clk) begin
          sva_domain_prev_r    <= domain_r;
          sva_ts_domain_prev_r <= ts_domain_r;
          sva_no_capture_r     <= i_rst_n && !capture;
          sva_no_land_r        <= i_rst_n && !land;
          sva_land_r           <= i_rst_n && land;
        end

        a_domain_held :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          sva_no_capture_r |-> domain_r === sva_domain_prev_r);
        a_domain_status_held :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          sva_no_land_r |-> ts_domain_r === sva_ts_domain_prev_r);

        // A landing reports the domain its capture was taken in
        always @(posedge i_clk) begin
          if (i_rst_n && sva_land_r) a_domain_landed : assert (ts_domain_r == sva_domain_prev_r);
        end
        // verilator coverage_on
`endif
      end else begin : g_system
        assign edge_ptp  = 1'b0;
        assign held_ptp  = 1'b0;
        assign domain[s] = 1'b0;
      end

      assign slot_domain[s] = held_ptp;
      assign step_now = held_ptp ? i_ptp_step : i_step;

      // Track the arm and the job from capture to result
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          armed_r     <= 1'b0;
          req_r       <= 1'b0;
          conv_r      <= 1'b0;
          step_seen_r <= 1'b0;
        end else begin
          // A new arm wins over the arm used up in the same clock
          if (use_arm) armed_r <= 1'b0;
          if (arm_write) armed_r <= 1'b1;

          if (capture) req_r <= 1'b1;
          if (req_r && i_seq_gnt[s]) begin
            req_r  <= 1'b0;
            conv_r <= 1'b1;
          end
          if (land) conv_r <= 1'b0;

          // Collect steps of the captured domain after the edge
          step_seen_r <= !capture && (step_seen_r || step_now);
        end
      end

      // Capture raw time and code, qualified by the request flag
      always_ff @(posedge i_clk) begin
        if (capture) begin
          raw_r  <= edge_ptp ? {i_ptp_time.ns, i_ptp_time.frac[FRAC_W-1-:TS_FRAC_W]}
              : {i_time.ns, i_time.frac[FRAC_W-1-:TS_FRAC_W]};
          code_r <= FINE_EN ? i_latch_fine[IN] : MID_CODE;
        end
      end

      // Write the timestamp and status
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ts_r      <= '0;
          new_r     <= 1'b0;
          overrun_r <= 1'b0;
          stepped_r <= 1'b0;
        end else begin
          if (status_write && status_wdata[ST_NEW+s]) new_r <= 1'b0;
          if (status_write && status_wdata[ST_OVERRUN+s]) overrun_r <= 1'b0;
          if (take && busy) overrun_r <= 1'b1;
          if (land) begin
            ts_r      <= i_seq_res.value;
            new_r     <= 1'b1;
            stepped_r <= step_seen_r || step_now;
          end
        end
      end

      assign armed[s]      = armed_r;
      assign requested[s]  = req_r;
      assign landed[s]     = land;
      assign dropped[s]    = take && busy;
      assign stamp[s]      = ts_r;
      assign fresh[s]      = new_r;
      assign overrun[s]    = overrun_r;
      assign stepped[s]    = stepped_r;
      assign o_seq_opnd[s] = '{a: raw_r, code: SOF_CODE_W'(code_r), default: '0};

`ifndef SYNTHESIS
      // verilator coverage_off
      // One job at a time, held until its grant. A waiting request is kept as
      // a register, cleared in reset, in place of |=>.
      logic sva_wait_r;

      always_ff @(posedge i_clk) begin
        sva_wait_r <= i_rst_n && req_r && !i_seq_gnt[s];
      end

      a_req_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_wait_r |-> req_r);
      // The operands in the clock before, for the hold check.
      // $stable as a comparison with a copy from the clock before, which each instance
      // keeps (Verilator 5.052 takes $stable in a generate loop from another instance)
      logic [ $bits(raw_r)-1:0] sva_raw_prev_r;
      logic [$bits(code_r)-1:0] sva_code_prev_r;

      always_ff @(posedge i_clk) begin
        sva_raw_prev_r  <= raw_r;
        sva_code_prev_r <= code_r;
      end

      a_opnd_stable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_wait_r |-> raw_r === sva_raw_prev_r && code_r === sva_code_prev_r);
      a_one_job :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_r && conv_r));
      a_result_expected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> conv_r);
      // verilator coverage_on
`endif
    end else begin : g_absent
      assign armed[s]       = 1'b0;
      assign requested[s]   = 1'b0;
      assign landed[s]      = 1'b0;
      assign dropped[s]     = 1'b0;
      assign stamp[s]       = '0;
      assign fresh[s]       = 1'b0;
      assign overrun[s]     = 1'b0;
      assign stepped[s]     = 1'b0;
      assign slot_domain[s] = 1'b0;
      assign domain[s]      = 1'b0;
      assign o_seq_opnd[s]  = '0;
    end
  end

  // Raise one overrun event for the drops of a clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_overrun_r <= 1'b0;
    end else begin
      irq_overrun_r <= |dropped;
    end
  end

  // Register read data
  logic [WORD_W-1:0] ctrl_word;
  logic [WORD_W-1:0] status_word;
  logic [WORD_W-1:0] frac_word;
  always_comb begin
    ctrl_word                       = '0;
    ctrl_word[CTRL_CONT+:MAX_LATCH] = cont;
    status_word                     = '0;
    status_word[ST_NEW+:SLOTS]      = fresh;
    status_word[ST_OVERRUN+:SLOTS]  = overrun;
    status_word[ST_ARMED+:SLOTS]    = armed;
    status_word[ST_STEPPED+:SLOTS]  = stepped;
    status_word[ST_DOMAIN+:SLOTS]   = domain;
    for (int s = 0; s < SLOTS; s++) frac_word[TS_FRAC_W*s+:TS_FRAC_W] = stamp[s][TS_FRAC_W-1:0];
  end

  always_comb begin
    o_reg_rsp = '0;
    case (group)
      GRP_CTRL: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {status_word, ctrl_word};
      end
      GRP_RISE0: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = stamp[0][TS_W-1:TS_FRAC_W];
      end
      GRP_FALL0: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = stamp[1][TS_W-1:TS_FRAC_W];
      end
      GRP_RISE1: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = stamp[2][TS_W-1:TS_FRAC_W];
      end
      GRP_FALL1: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = stamp[3][TS_W-1:TS_FRAC_W];
      end
      GRP_FRAC: begin
        o_reg_rsp.hit   = !i_reg_req.addr[2];
        o_reg_rsp.rdata = {{WORD_W{1'b0}}, frac_word};
      end
      default: o_reg_rsp = '0;
    endcase
  end

  assign o_seq_req           = requested;
  assign o_irq_latch0        = irq_new[0];
  assign o_irq_latch1        = irq_new[1];
  assign o_irq_latch_overrun = irq_overrun_r;

  // Fields that this unit never reads, and inputs of the slots a build leaves out
  logic unused_inputs;
  assign unused_inputs = ^{
      i_reg_req.rd,
      i_reg_req.dg,
      i_reg_req.wstrb[7:5],
      i_reg_req.wstrb[3:2],
      i_latch,
      i_latch_fine,
      i_seq_gnt,
      i_time,
      i_seq_res,
      i_step,
      i_ptp_time,
      i_ptp_step,
      i_latch_ptp,
      status_wdata,
      slot_domain,
      status_write,
      level,
      landed
  };

`ifndef SYNTHESIS
  // verilator coverage_off
  // A grant only answers a request
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_seq_gnt & ~requested) == '0);

  // Nothing leaves the unit in reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_seq_req == '0 && !o_irq_latch0 &&
    !o_irq_latch1 && !o_irq_latch_overrun);

  // An overrun event comes with its OVERRUN bit
  always @(posedge i_clk) begin
    if (i_rst_n && o_irq_latch_overrun) a_overrun_cause : assert (|overrun);
  end
  // verilator coverage_on
`endif

endmodule
