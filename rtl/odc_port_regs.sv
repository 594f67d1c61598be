// Otley-DC port receive latch registers

module odc_port_regs
  import odc_pkg::*;
(
    input  reg_req_t                             i_reg_req,
    output reg_rsp_t                             o_reg_rsp,
    output logic                                 o_host_arm,
    output logic                                 o_dg_arm,
    output logic                                 o_clear_done,
    output logic                                 o_clear_invalid,
    output logic                                 o_clear_overrun,
    output logic                                 o_clear_arm_lost,
    output logic                                 o_clear_code_range,
    output logic     [MAX_PORTS-1:1]             o_clear_mismatch,
    output logic     [MAX_PORTS-1:0]             o_clear_changed,
    output logic     [MAX_PORTS-1:1][       3:0] o_fwd_strobe,
    output logic     [MAX_PORTS-1:1][      31:0] o_fwd_data,
    output logic                                 o_tag_write,
    output logic     [MAX_PORTS-1:1][       1:0] o_tag_data,
    input  logic                                 i_armed,
    input  logic                                 i_host_pend,
    input  logic                                 i_done,
    input  logic                                 i_invalid,
    input  logic                                 i_overrun,
    input  logic                                 i_arm_lost,
    input  logic                                 i_code_range,
    input  logic     [MAX_PORTS-1:0]             i_valid,
    input  logic     [MAX_PORTS-1:1]             i_loop_range,
    input  logic     [MAX_PORTS-1:0]             i_speed,
    input  logic     [MAX_PORTS-1:1]             i_mismatch,
    input  logic     [MAX_PORTS-1:0]             i_speed_changed,
    input  logic     [     TS_W-1:0]             i_rx0,
    input  logic     [MAX_PORTS-1:1][TS32_W-1:0] i_rx,
    input  logic     [MAX_PORTS-1:1][      31:0] i_loop,
    input  logic     [MAX_PORTS-1:1][      31:0] i_fwd,
    input  logic     [MAX_PORTS-1:1][       1:0] i_tag
);

  localparam int LAST_PORT = MAX_PORTS - 1;
  localparam logic [11:3] GROUP_ARM = REG_RX_ARM[11:3];
  localparam logic [11:3] GROUP_RX0 = REG_RX0_LO[11:3];
  localparam logic [11:3] GROUP_RX12 = REG_RX1[11:3];
  localparam logic [11:3] GROUP_RX3 = REG_RX3[11:3];
  localparam logic [11:3] GROUP_LOOP12 = REG_LOOP1[11:3];
  localparam logic [11:3] GROUP_LOOP3 = REG_LOOP3[11:3];
  localparam logic [11:3] GROUP_FWD12 = REG_FWD1[11:3];
  localparam logic [11:3] GROUP_FWD3 = REG_FWD3[11:3];

  // RX_STATUS fields
  localparam int ST_DONE = 0;
  localparam int ST_INVALID = 1;
  localparam int ST_OVERRUN = 2;
  localparam int ST_ARM_LOST = 3;
  localparam int ST_CODE_RANGE = 4;
  localparam int ST_VALID = 8;
  localparam int ST_RANGE = 12;
  localparam int ST_SPEED = 16;
  localparam int ST_MISMATCH = 20;
  localparam int ST_CHANGED = 24;

  // FWD_SPEED is the high word of the FWD3 group, its tags in the low byte
  localparam int FWD_SPEED_STROBE = 4;
  localparam int TAG_W = 2;

  // Reads have no side effects in this unit
  logic unused_read;
  assign unused_read = i_reg_req.rd;

  // Decode writes
  logic [11:3] group;
  logic        wr_arm;
  logic [31:0] status_clear;
  assign group              = i_reg_req.addr[11:3];
  assign wr_arm             = i_reg_req.wr && group == GROUP_ARM && |i_reg_req.wstrb[3:0];
  assign o_host_arm         = wr_arm && !i_reg_req.dg;
  assign o_dg_arm           = wr_arm && i_reg_req.dg;

  // Clear sticky bits written with one. Unwritten bytes of wdata are zero on
  // the register path.
  assign status_clear       = (i_reg_req.wr && group == GROUP_ARM) ? i_reg_req.wdata[63:32] : '0;
  assign o_clear_done       = status_clear[ST_DONE];
  assign o_clear_invalid    = status_clear[ST_INVALID];
  assign o_clear_overrun    = status_clear[ST_OVERRUN];
  assign o_clear_arm_lost   = status_clear[ST_ARM_LOST];
  assign o_clear_code_range = status_clear[ST_CODE_RANGE];
  assign o_clear_mismatch   = status_clear[ST_MISMATCH+1+:LAST_PORT];
  assign o_clear_changed    = status_clear[ST_CHANGED+:MAX_PORTS];

  // FWD1 and FWD3 are low words of their groups, FWD2 the high word
  always_comb begin
    o_fwd_strobe = '0;
    if (i_reg_req.wr && group == GROUP_FWD12) begin
      o_fwd_strobe[1] = i_reg_req.wstrb[3:0];
      o_fwd_strobe[2] = i_reg_req.wstrb[7:4];
    end
    if (i_reg_req.wr && group == GROUP_FWD3) begin
      o_fwd_strobe[3] = i_reg_req.wstrb[3:0];
    end
    o_fwd_data[1] = i_reg_req.wdata[31:0];
    o_fwd_data[2] = i_reg_req.wdata[63:32];
    o_fwd_data[3] = i_reg_req.wdata[31:0];
  end

  assign o_tag_write = i_reg_req.wr && group == GROUP_FWD3 && i_reg_req.wstrb[FWD_SPEED_STROBE];
  assign o_tag_data  = i_reg_req.wdata[32+:TAG_W*LAST_PORT];

  // Read data
  logic [31:0] arm_word;
  logic [31:0] status_word;
  logic [31:0] frac_word;
  logic [31:0] fwd_speed_word;
  always_comb begin
    arm_word = {30'b0, i_host_pend, i_armed};
    status_word = '0;
    status_word[ST_DONE] = i_done;
    status_word[ST_INVALID] = i_invalid;
    status_word[ST_OVERRUN] = i_overrun;
    status_word[ST_ARM_LOST] = i_arm_lost;
    status_word[ST_CODE_RANGE] = i_code_range;
    status_word[ST_VALID+:MAX_PORTS] = i_valid;
    status_word[ST_RANGE+1+:LAST_PORT] = i_loop_range;
    status_word[ST_SPEED+:MAX_PORTS] = i_speed;
    status_word[ST_MISMATCH+1+:LAST_PORT] = i_mismatch;
    status_word[ST_CHANGED+:MAX_PORTS] = i_speed_changed;
    frac_word = {i_rx[3][7:0], i_rx[2][7:0], i_rx[1][7:0], i_rx0[7:0]};
    fwd_speed_word = 32'(i_tag);
  end

  always_comb begin
    o_reg_rsp = '0;
    case (group)
      GROUP_ARM: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {status_word, arm_word};
      end
      GROUP_RX0: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = i_rx0[TS_W-1:TS_FRAC_W];
      end
      GROUP_RX12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {i_rx[2][TS32_W-1:TS_FRAC_W], i_rx[1][TS32_W-1:TS_FRAC_W]};
      end
      GROUP_RX3: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {frac_word, i_rx[3][TS32_W-1:TS_FRAC_W]};
      end
      GROUP_LOOP12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {i_loop[2], i_loop[1]};
      end
      GROUP_LOOP3: begin
        o_reg_rsp.hit   = !i_reg_req.addr[2];
        o_reg_rsp.rdata = {32'b0, i_loop[3]};
      end
      GROUP_FWD12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {i_fwd[2], i_fwd[1]};
      end
      GROUP_FWD3: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {fwd_speed_word, i_fwd[3]};
      end
      default: o_reg_rsp = '0;
    endcase
  end

endmodule
