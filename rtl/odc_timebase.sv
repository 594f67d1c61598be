// Otley-DC time base

module odc_timebase
  import odc_pkg::*;
#(
    parameter bit PTP_EN = 1'b1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  reg_req_t                 i_reg_req,
    output reg_rsp_t                 o_reg_rsp,
    input  logic signed [TRIM_W-1:0] i_trim,
    input  logic        [  NS_W-1:0] i_offset,
    output systime_t                 o_time,
    output logic                     o_step,
    output time_stage_t              o_ptp_stage
);

  localparam int WORD_W = 32;
  localparam int BYTE_W = 8;
  localparam int TIME_BYTES = NS_W / BYTE_W;
  localparam int SUM_W = WORD_W + STAGE_CARRY_W;
  localparam logic [WORD_W-1:0] ONE_NS = 1;

  // Register groups of 8 bytes and the address bits that tell them apart
  localparam int GROUP_W = 9;
  localparam logic [GROUP_W-1:0] GRP_LOAD = REG_LOAD_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_STEP = REG_STEP_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_OFFSET = REG_OFFSET_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_TRIM = REG_TRIM[11:3];
  localparam logic [GROUP_W-1:0] GRP_PTP_LOAD = REG_PTP_LOAD_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_PTP_STEP = REG_PTP_STEP_LO[11:3];
  localparam int PTP_BIT = 10;
  localparam int OFFSET_BIT = 5;
  localparam int STEP_BIT = 3;

  // Register decode
  logic                            load_group;
  logic                            step_group;
  logic                            offset_group;
  logic                            ptp_load_group;
  logic                            ptp_step_group;
  logic                            trim_word;
  logic                            host_commit;
  logic                            host_load;
  logic                            host_step;
  logic                            offset_write;
  logic                            ptp_commit;
  logic                            ptp_load;
  logic                            ptp_step;
  logic                            request;
  logic                            load;
  logic                            ptp_block;
  logic        [         NS_W-1:0] write_value;
  logic        [   TIME_BYTES-1:0] offset_strobe;
  logic        [         NS_W-1:0] offset_old;
  logic        [         NS_W-1:0] subtrahend;
  logic                            load_pick;

  // Staged addend
  logic        [       WORD_W-1:0] addend_lo;
  logic        [STAGE_CARRY_W-1:0] addend_lo_carry;
  logic        [       WORD_W-1:0] addend_hi;
  logic                            stage_request_r;
  logic                            stage_ptp_r;
  logic                            stage_zero;
  logic                            stage_valid;
  logic                            stage_load_r;
  logic        [         NS_W-1:0] stage_addend_r;
  logic        [STAGE_CARRY_W-1:0] stage_carry_r;
  time_stage_t                     sys_stage;

  // Counter
  logic signed [       TRIM_W-1:0] applied_trim;

  // Decode register groups
  assign load_group = (i_reg_req.addr[11:3] == GRP_LOAD);
  assign step_group = (i_reg_req.addr[11:3] == GRP_STEP);
  assign offset_group = (i_reg_req.addr[11:3] == GRP_OFFSET);
  assign ptp_load_group = (i_reg_req.addr[11:3] == GRP_PTP_LOAD);
  assign ptp_step_group = (i_reg_req.addr[11:3] == GRP_PTP_STEP);
  assign trim_word = (i_reg_req.addr == REG_TRIM[11:2]);

  // Answer register reads
  assign o_reg_rsp.hit = load_group | step_group | trim_word;
  assign o_reg_rsp.rdata = (i_reg_req.addr[11:3] == GRP_TRIM) ? {{WORD_W{1'b0}}, applied_trim} : '0;

  // Commit on a write that carries the high word
  // The register path delivers unwritten bytes as zero, so the write data is
  // taken as it comes and no strobe sits in front of the addend adders.
  assign host_commit = i_reg_req.wr & (|i_reg_req.wstrb[TIME_BYTES-1:TIME_BYTES/2]);
  assign host_load = host_commit & load_group;
  assign host_step = host_commit & step_group;
  assign write_value = i_reg_req.wdata;

  // Every OFFSET write steps by the written bytes minus the bytes they replace
  assign offset_write = i_reg_req.wr & offset_group;

  // Take PTP loads and steps from the host alone
  assign ptp_commit = PTP_EN && host_commit && !i_reg_req.dg;
  assign ptp_load = ptp_commit & ptp_load_group;
  assign ptp_step = ptp_commit & ptp_step_group;

  assign request = host_load | host_step | offset_write | ptp_load | ptp_step;
  assign load = host_load | ptp_load;

  // Pick the subtrahend and the load value
  // The path carries one access per clock, so the five requests never meet
  // and share one sum. The subtrahend is the replaced OFFSET bytes, and 0 for
  // STEP and both PTP groups. Single address bits tell the groups apart, which
  // keeps the full decode out of the carry chain. PTP_LOAD shares the OFFSET
  // bit value, so the PTP block bit must clear the subtrahend as well.
  assign ptp_block = PTP_EN && i_reg_req.addr[PTP_BIT] != REG_OFFSET_LO[PTP_BIT];

  assign offset_strobe = i_reg_req.wstrb
      & {TIME_BYTES{i_reg_req.addr[OFFSET_BIT] == REG_OFFSET_LO[OFFSET_BIT] && !ptp_block}};
  always_comb begin
    for (int b = 0; b < TIME_BYTES; b++) begin
      offset_old[BYTE_W*b+:BYTE_W] = offset_strobe[b] ? i_offset[BYTE_W*b+:BYTE_W] : '0;
    end
  end

  assign subtrahend = offset_old;

  always_comb begin
    if (ptp_block) begin
      load_pick = i_reg_req.addr[OFFSET_BIT] == REG_PTP_LOAD_LO[OFFSET_BIT];
    end else begin
      load_pick = i_reg_req.addr[OFFSET_BIT] != REG_OFFSET_LO[OFFSET_BIT]
          && i_reg_req.addr[STEP_BIT] != REG_STEP_LO[STEP_BIT];
    end
  end

  // Form addend S = value - subtrahend + 1 ns, which is value + ~subtrahend + 2
  // A load stages the value past the adder, so that its select comes after the
  // carry chain and not in front of it. The low word can carry 2 into the
  // upper word.
  assign {addend_lo_carry, addend_lo} = {{STAGE_CARRY_W{1'b0}}, write_value[WORD_W-1:0]}
      + {{STAGE_CARRY_W{1'b0}}, ~subtrahend[WORD_W-1:0]} + SUM_W'(2);
  assign addend_hi = write_value[NS_W-1:WORD_W] + ~subtrahend[NS_W-1:WORD_W];

  // Stage the addend with the counter it lands in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_request_r <= 1'b0;
      stage_load_r    <= 1'b0;
    end else begin
      stage_request_r <= request;
      stage_load_r    <= load;
    end
  end

  if (PTP_EN) begin : g_ptp_tag
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_ptp_r <= 1'b0;
      end else begin
        stage_ptp_r <= ptp_block;
      end
    end
  end else begin : g_no_tag
    assign stage_ptp_r = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    stage_addend_r <= load_pick ? write_value : {addend_hi, addend_lo};
    stage_carry_r  <= load_pick ? '0 : addend_lo_carry;
  end

  // Drop steps of zero, which leave S at 1 ns, while a load always lands
  always_comb begin
    case (stage_carry_r)
      STAGE_CARRY_W'(0): stage_zero = stage_addend_r[NS_W-1:WORD_W] == '0;
      STAGE_CARRY_W'(1): stage_zero = stage_addend_r[NS_W-1:WORD_W] == '1;
      default: stage_zero = stage_addend_r[NS_W-1:WORD_W] == ~ONE_NS;
    endcase
    stage_zero = stage_zero && stage_addend_r[WORD_W-1:0] == ONE_NS;
  end

  assign stage_valid = stage_request_r & (stage_load_r | ~stage_zero);

  // Hand the staged request to the counter of its tag
  assign sys_stage.land = stage_valid & ~stage_ptp_r;
  assign sys_stage.load = stage_load_r;
  assign sys_stage.carry = stage_carry_r;
  assign sys_stage.addend = stage_addend_r;

  if (PTP_EN) begin : g_ptp_stage
    assign o_ptp_stage.land   = stage_valid & stage_ptp_r;
    assign o_ptp_stage.load   = stage_load_r;
    assign o_ptp_stage.carry  = stage_carry_r;
    assign o_ptp_stage.addend = stage_addend_r;
  end else begin : g_no_ptp_stage
    assign o_ptp_stage = '0;
  end

  // Count the time
  odc_time_counter u_counter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_stage(sys_stage),
      .i_trim (i_trim),
      .o_time (o_time),
      .o_step (o_step),
      .o_trim (applied_trim)
  );

  // Reads have no side effect and every writer is treated alike
  logic unused_inputs;

  assign unused_inputs = ^{i_reg_req.rd, i_reg_req.dg};

`ifndef SYNTHESIS
  // verilator coverage_off
  // The subtrahend, the load value and the tag pick their group by address
  // bits alone
  initial begin
    assert (REG_OFFSET_LO[OFFSET_BIT] != REG_LOAD_LO[OFFSET_BIT]
            && REG_LOAD_LO[OFFSET_BIT] == REG_STEP_LO[OFFSET_BIT]
            && REG_LOAD_LO[11:STEP_BIT+1] == REG_STEP_LO[11:STEP_BIT+1]
            && REG_LOAD_LO[STEP_BIT] != REG_STEP_LO[STEP_BIT]);
    assert (REG_PTP_LOAD_LO[PTP_BIT] != REG_OFFSET_LO[PTP_BIT]
            && REG_PTP_STEP_LO[PTP_BIT] != REG_OFFSET_LO[PTP_BIT]
            && REG_LOAD_LO[PTP_BIT] == REG_OFFSET_LO[PTP_BIT]
            && REG_STEP_LO[PTP_BIT] == REG_OFFSET_LO[PTP_BIT]
            && REG_PTP_LOAD_LO[OFFSET_BIT] != REG_PTP_STEP_LO[OFFSET_BIT]);
  end
  // verilator coverage_on
`endif

endmodule
