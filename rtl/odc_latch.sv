// Otley-DC LATCH unit

module odc_latch
  import odc_pkg::*;
#(
    parameter int NUM_LATCH = 2,
    parameter bit FINE_EN   = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic      [      MAX_LATCH-1:0]      i_latch,
    input  logic      [      MAX_LATCH-1:0][3:0] i_latch_fine,
    input  systime_t                             i_time,
    input  logic                                 i_step,
    input  reg_req_t                             i_reg_req,
    output reg_rsp_t                             o_reg_rsp,
    output logic      [NUM_LATCH_SLOTS-1:0]      o_seq_req,
    input  logic      [NUM_LATCH_SLOTS-1:0]      i_seq_gnt,
    output seq_opnd_t [NUM_LATCH_SLOTS-1:0]      o_seq_opnd,
    input  seq_res_t                             i_seq_res,
    output logic                                 o_irq_latch0,
    output logic                                 o_irq_latch1,
    output logic                                 o_irq_latch_overrun
);

  localparam int SLOTS = NUM_LATCH_SLOTS;
  localparam int CODE_W = 4;
  localparam int WORD_W = 32;

  // Code taken for every edge when the converters are not built
  localparam logic [CODE_W-1:0] MID_CODE = 4'd8;

  // Register groups of 8 bytes
  localparam logic [11:3] GRP_CTRL = REG_LATCH_CTRL[11:3];
  localparam logic [11:3] GRP_RISE0 = REG_LATCH0_RISE_LO[11:3];
  localparam logic [11:3] GRP_FALL0 = REG_LATCH0_FALL_LO[11:3];
  localparam logic [11:3] GRP_RISE1 = REG_LATCH1_RISE_LO[11:3];
  localparam logic [11:3] GRP_FALL1 = REG_LATCH1_FALL_LO[11:3];
  localparam logic [11:3] GRP_FRAC = REG_LATCH_FRAC[11:3];

  // LATCH_CTRL and LATCH_STATUS fields
  localparam int CTRL_ARM = 8;
  localparam int ST_NEW = 0;
  localparam int ST_OVERRUN = 4;
  localparam int ST_ARMED = 8;
  localparam int ST_STEPPED = 12;

  // Built inputs and slots, slot 2n rising and 2n + 1 falling of input n
  logic [MAX_LATCH-1:0] input_en;
  logic [    SLOTS-1:0] slot_en;
  always_comb begin
    for (int n = 0; n < MAX_LATCH; n++) input_en[n] = (n < NUM_LATCH);
    for (int s = 0; s < SLOTS; s++) slot_en[s] = input_en[s>>1];
  end

  // Input levels and modes
  logic [MAX_LATCH-1:0]             level_r;
  logic [MAX_LATCH-1:0]             cont_r;

  // Slots
  logic [    SLOTS-1:0]             armed_r;
  logic [    SLOTS-1:0]             req_r;
  logic [    SLOTS-1:0]             conv_r;
  logic [    SLOTS-1:0]             step_seen_r;
  logic [    SLOTS-1:0][  TS_W-1:0] raw_r;
  logic [    SLOTS-1:0][CODE_W-1:0] code_r;

  // Visible registers
  logic [    SLOTS-1:0][  TS_W-1:0] ts_r;
  logic [    SLOTS-1:0]             new_r;
  logic [    SLOTS-1:0]             overrun_r;
  logic [    SLOTS-1:0]             stepped_r;
  logic [MAX_LATCH-1:0]             irq_new_r;
  logic                             irq_overrun_r;

  // Register access decode
  logic [         11:3]             group;
  logic [MAX_LATCH-1:0]             mode_write;
  logic [MAX_LATCH-1:0]             arm_write;
  logic                             status_write;
  assign group = i_reg_req.addr[11:3];
  always_comb begin
    mode_write = '0;
    arm_write  = '0;
    if (i_reg_req.wr && group == GRP_CTRL) begin
      for (int n = 0; n < MAX_LATCH; n++) begin
        mode_write[n] = input_en[n] && i_reg_req.wstrb[0];
        arm_write[n]  = input_en[n] && i_reg_req.wstrb[1] && i_reg_req.wdata[CTRL_ARM+n];
      end
    end
  end

  // Clear NEW and OVERRUN written with one
  logic [WORD_W-1:0] status_wdata;
  assign status_wdata = i_reg_req.wdata[2*WORD_W-1:WORD_W];
  assign status_write = i_reg_req.wr && group == GRP_CTRL && i_reg_req.wstrb[4];

  // Edges of this clock, rising slots on a new level of one
  logic [SLOTS-1:0] edge_now;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      edge_now[s] = slot_en[s] && (i_latch[s>>1] != level_r[s>>1]) && (i_latch[s>>1] == !s[0]);
    end
  end

  // Results of the slot jobs
  logic [SLOTS-1:0] land;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      land[s] = slot_en[s] && i_seq_res.valid && i_seq_res.last &&
                i_seq_res.job == job_e'(int'(JOB_LATCH0) + s);
    end
  end

  // Take, capture or drop each edge
  logic [SLOTS-1:0] open_now;
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0] take;
  logic [SLOTS-1:0] capture;
  logic [SLOTS-1:0] drop;
  logic [SLOTS-1:0] use_arm;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      open_now[s] = cont_r[s>>1] || armed_r[s];
      busy[s]     = req_r[s] || (conv_r[s] && !land[s]);
      take[s]     = edge_now[s] && open_now[s];
      capture[s]  = take[s] && !busy[s];
      drop[s]     = take[s] && busy[s];
      use_arm[s]  = take[s] && !cont_r[s>>1];
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r     <= '0;
      cont_r      <= '0;
      armed_r     <= '0;
      req_r       <= '0;
      conv_r      <= '0;
      step_seen_r <= '0;
    end else begin
      level_r <= i_latch & input_en;
      for (int n = 0; n < MAX_LATCH; n++) begin
        if (mode_write[n]) cont_r[n] <= i_reg_req.wdata[n];
      end

      for (int s = 0; s < SLOTS; s++) begin
        // A new arm wins over the arm used up in the same clock
        if (use_arm[s]) armed_r[s] <= 1'b0;
        if (arm_write[s>>1]) armed_r[s] <= 1'b1;

        // Track the job from capture to result
        if (capture[s]) req_r[s] <= 1'b1;
        if (req_r[s] && i_seq_gnt[s]) begin
          req_r[s]  <= 1'b0;
          conv_r[s] <= 1'b1;
        end
        if (land[s]) conv_r[s] <= 1'b0;

        // Collect steps after the captured edge
        step_seen_r[s] <= !capture[s] && (step_seen_r[s] || i_step);
      end
    end
  end

  // Raw time and code, qualified by the request flags
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (capture[s]) begin
        raw_r[s]  <= {i_time.ns, i_time.frac[FRAC_W-1-:TS_FRAC_W]};
        code_r[s] <= FINE_EN ? i_latch_fine[s>>1] : MID_CODE;
      end
    end
  end

  // Timestamps, status and interrupt events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r          <= '0;
      new_r         <= '0;
      overrun_r     <= '0;
      stepped_r     <= '0;
      irq_new_r     <= '0;
      irq_overrun_r <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (status_write && status_wdata[ST_NEW+s]) new_r[s] <= 1'b0;
        if (status_write && status_wdata[ST_OVERRUN+s]) overrun_r[s] <= 1'b0;
        if (drop[s]) overrun_r[s] <= 1'b1;
        if (land[s]) begin
          ts_r[s]      <= i_seq_res.value;
          new_r[s]     <= 1'b1;
          stepped_r[s] <= step_seen_r[s] || i_step;
        end
      end
      for (int n = 0; n < MAX_LATCH; n++) begin
        irq_new_r[n] <= land[2*n] || land[2*n+1];
      end
      irq_overrun_r <= |drop;
    end
  end

  // Sequencer requests and operands
  always_comb begin
    o_seq_req  = req_r;
    o_seq_opnd = '0;
    for (int s = 0; s < SLOTS; s++) begin
      o_seq_opnd[s].a    = raw_r[s];
      o_seq_opnd[s].code = code_r[s];
    end
  end

  // Register read data
  logic [WORD_W-1:0] ctrl_word;
  logic [WORD_W-1:0] status_word;
  logic [WORD_W-1:0] frac_word;
  always_comb begin
    ctrl_word                      = '0;
    ctrl_word[MAX_LATCH-1:0]       = cont_r;
    status_word                    = '0;
    status_word[ST_NEW+:SLOTS]     = new_r;
    status_word[ST_OVERRUN+:SLOTS] = overrun_r;
    status_word[ST_ARMED+:SLOTS]   = armed_r;
    status_word[ST_STEPPED+:SLOTS] = stepped_r;
    for (int s = 0; s < SLOTS; s++) frac_word[8*s+:8] = ts_r[s][TS_FRAC_W-1:0];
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
        o_reg_rsp.rdata = ts_r[0][TS_W-1:TS_FRAC_W];
      end
      GRP_FALL0: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = ts_r[1][TS_W-1:TS_FRAC_W];
      end
      GRP_RISE1: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = ts_r[2][TS_W-1:TS_FRAC_W];
      end
      GRP_FALL1: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = ts_r[3][TS_W-1:TS_FRAC_W];
      end
      GRP_FRAC: begin
        o_reg_rsp.hit   = !i_reg_req.addr[2];
        o_reg_rsp.rdata = {{WORD_W{1'b0}}, frac_word};
      end
      default: o_reg_rsp = '0;
    endcase
    if (!o_reg_rsp.hit) o_reg_rsp.rdata = '0;
  end

  assign o_irq_latch0        = irq_new_r[0];
  assign o_irq_latch1        = irq_new_r[1];
  assign o_irq_latch_overrun = irq_overrun_r;

  // Fields that this unit never reads
  logic unused_inputs;
  assign unused_inputs = ^{
      i_reg_req.rd,
      i_reg_req.dg,
      i_reg_req.wstrb[7:5],
      i_latch,
      i_latch_fine,
      i_reg_req.wstrb[3:2],
      i_time.frac[FRAC_W-TS_FRAC_W-1:0],
      i_seq_res.sel,
      i_seq_res.flag
  };

`ifndef SYNTHESIS
  for (genvar g = 0; g < SLOTS; g++) begin : g_slot_checks
    // One job per slot, held until its grant
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r[g] && !i_seq_gnt[g] |=> req_r[g]);
    a_opnd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r[g] && !i_seq_gnt[g] |=> $stable(
        raw_r[g]
    ) && $stable(
        code_r[g]
    ));
    a_one_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_r[g] && conv_r[g]));
    a_gnt_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_gnt[g] |-> req_r[g]);
    a_result_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) land[g] |-> conv_r[g]);

    // A removed input never starts a job
    a_removed_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !slot_en[g] |-> !req_r[g] && !conv_r[g] && !armed_r[g] && !new_r[g]);
  end

  // Only a taken edge sets OVERRUN
  a_overrun_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_latch_overrun |-> |overrun_r);

  // Nothing leaves the unit in reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_seq_req == '0 && !o_irq_latch0 &&
    !o_irq_latch1 && !o_irq_latch_overrun);
`endif

endmodule
