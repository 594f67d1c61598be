// Otley-DC time base

module odc_timebase
  import odc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  reg_req_t                 i_reg_req,
    output reg_rsp_t                 o_reg_rsp,
    input  logic signed [TRIM_W-1:0] i_trim,
    input  logic        [  NS_W-1:0] i_offset,
    output systime_t                 o_time,
    output logic                     o_step
);

  localparam int WORD_W = 32;
  localparam int BYTE_W = 8;
  localparam int TIME_BYTES = NS_W / BYTE_W;

  // Register groups of 8 bytes and the address bits that tell them apart
  localparam int GROUP_W = 9;
  localparam logic [GROUP_W-1:0] GRP_LOAD = REG_LOAD_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_STEP = REG_STEP_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_OFFSET = REG_OFFSET_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_TRIM = REG_TRIM[11:3];
  localparam int OFFSET_BIT = 5;
  localparam int STEP_BIT = 3;

  // Register decode
  logic                         load_group;
  logic                         step_group;
  logic                         offset_group;
  logic                         trim_word;
  logic                         host_commit;
  logic                         host_load;
  logic                         host_step;
  logic                         offset_write;
  logic                         request;
  logic        [      NS_W-1:0] write_value;
  logic        [TIME_BYTES-1:0] offset_strobe;
  logic        [      NS_W-1:0] offset_old;
  logic        [      NS_W-1:0] subtrahend;
  logic                         load_pick;

  // Counter
  logic signed [    TRIM_W-1:0] applied_trim;

  // Decode register groups
  assign load_group = (i_reg_req.addr[11:3] == GRP_LOAD);
  assign step_group = (i_reg_req.addr[11:3] == GRP_STEP);
  assign offset_group = (i_reg_req.addr[11:3] == GRP_OFFSET);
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

  assign request = host_load | host_step | offset_write;

  // Pick the subtrahend and the load value
  // The path carries one access per clock, so the three requests never meet
  // and share the counter's one sum. The subtrahend is the replaced OFFSET
  // bytes and 0 for STEP. Single address bits tell the groups apart, which
  // keeps the full decode out of the carry chain.
  assign offset_strobe = i_reg_req.wstrb
      & {TIME_BYTES{i_reg_req.addr[OFFSET_BIT] == REG_OFFSET_LO[OFFSET_BIT]}};
  always_comb begin
    for (int b = 0; b < TIME_BYTES; b++) begin
      offset_old[BYTE_W*b+:BYTE_W] = offset_strobe[b] ? i_offset[BYTE_W*b+:BYTE_W] : '0;
    end
  end

  assign subtrahend = offset_old;
  assign load_pick = i_reg_req.addr[OFFSET_BIT] != REG_OFFSET_LO[OFFSET_BIT]
      && i_reg_req.addr[STEP_BIT] != REG_STEP_LO[STEP_BIT];

  // Count the time
  odc_time_counter u_counter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_request   (request),
      .i_load      (host_load),
      .i_load_pick (load_pick),
      .i_value     (write_value),
      .i_subtrahend(subtrahend),
      .i_trim      (i_trim),
      .o_time      (o_time),
      .o_step      (o_step),
      .o_trim      (applied_trim)
  );

  // Reads have no side effect and every writer is treated alike
  logic unused_inputs;

  assign unused_inputs = ^{i_reg_req.rd, i_reg_req.dg};

`ifndef SYNTHESIS
  // verilator coverage_off
  // The subtrahend picks its group by two address bits alone
  initial begin
    assert (REG_OFFSET_LO[OFFSET_BIT] != REG_LOAD_LO[OFFSET_BIT]
            && REG_LOAD_LO[OFFSET_BIT] == REG_STEP_LO[OFFSET_BIT]
            && REG_LOAD_LO[11:STEP_BIT+1] == REG_STEP_LO[11:STEP_BIT+1]
            && REG_LOAD_LO[STEP_BIT] != REG_STEP_LO[STEP_BIT]);
  end
  // verilator coverage_on
`endif

endmodule
