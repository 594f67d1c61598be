// Otley-DC host interface

module odc_regs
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
    parameter bit PTP_EN = 1'b1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic     [          11:0] i_paddr,
    input  logic     [          31:0] i_pwdata,
    input  logic     [           3:0] i_pstrb,
    input  logic     [           2:0] i_pprot,
    output logic     [          31:0] o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    input  reg_req_t                  i_dg_req,
    output logic     [          63:0] o_dg_rdata,
    output reg_req_t                  o_reg_req,
    input  reg_rsp_t [NUM_SLAVES-1:0] i_reg_rsp,
    input  systime_t                  i_time,
    input  logic     [   NUM_IRQ-1:0] i_irq_event,
    output ctrl_t                     o_ctrl,
    output logic                      o_irq
);

  localparam int WORD_W = 32;
  localparam int GROUP_DATA_W = 2 * WORD_W;
  localparam int STRB_W = WORD_W / 8;
  localparam int GROUP_W = 9;
  localparam int IRQ_PAD_W = WORD_W - NUM_IRQ;
  localparam int CTRL_W = $bits(ctrl_t);

  // Staging and snapshot sets: the main one, and the PTP block's own
  localparam int NUM_SETS = 2;
  localparam int SET_MAIN = 0;
  localparam int SET_PTP = 1;

  // Interrupt sources that the build keeps
  localparam logic [NUM_IRQ-1:0] IRQ_BUILT = ~(
      (NUM_IRQ'(!SYNC1_EN) << IRQ_SYNC1) |
      (NUM_IRQ'(NUM_LATCH < 1) << IRQ_LATCH0) |
      (NUM_IRQ'(NUM_LATCH < 2) << IRQ_LATCH1) |
      (NUM_IRQ'(NUM_LATCH < 1) << IRQ_LATCH_OVERRUN) |
      (NUM_IRQ'(!GBE_EN) << IRQ_SPEED) |
      (NUM_IRQ'(!RING_EN) << IRQ_LINK) |
      (NUM_IRQ'(!PTP_EN) << IRQ_PAIR));

  // ID register layout
  typedef struct packed {
    logic [7:0] magic;
    logic [7:0] version;
    logic       spare_high;
    logic       ptp;
    logic       ring;
    logic       gbe;
    logic       loop_diff;
    logic       holdover;
    logic       fine;
    logic       sync1;
    logic [1:0] spare_mid;
    logic [1:0] latches;
    logic       spare_low;
    logic [2:0] ports;
  } id_t;

  localparam id_t ID_VALUE = '{
      magic: ODC_ID_MAGIC,
      version: ODC_VERSION,
      spare_high: 1'b0,
      ptp: PTP_EN,
      ring: RING_EN,
      gbe: GBE_EN,
      loop_diff: LOOP_DIFF_EN,
      holdover: HOLDOVER_EN,
      fine: FINE_EN,
      sync1: SYNC1_EN,
      spare_mid: '0,
      latches: 2'(NUM_LATCH),
      spare_low: 1'b0,
      ports: 3'(NUM_PORTS)
  };

  // Host port sequence
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_ACCESS,
    APB_DONE
  } apb_state_e;

  apb_state_e                    state_r;
  apb_state_e                    state_nxt;

  // Shared path
  reg_req_t                      req_r;
  reg_req_t                      req_nxt;
  reg_req_t                      apb_req;
  logic                          dg_active;
  logic                          apb_start;
  logic                          apb_issue;
  logic       [      WORD_W-1:0] pwdata_written;

  // APB address decode
  logic       [     GROUP_W-1:0] apb_group;
  logic                          apb_high;
  logic                          apb_ptp;
  logic       [    NUM_SETS-1:0] apb_set;
  logic                          apb_reg64;
  logic                          apb_stage;
  logic                          apb_commit;

  // Low-word staging for 64-bit writes, one per set
  logic       [    NUM_SETS-1:0] stage_valid;
  logic       [    NUM_SETS-1:0] stage_hit;
  logic       [      WORD_W-1:0] stage_data        [NUM_SETS];
  logic       [      STRB_W-1:0] stage_strb        [NUM_SETS];
  logic                          stage_match;
  logic       [      WORD_W-1:0] stage_data_sel;
  logic       [      STRB_W-1:0] stage_strb_sel;

  // High-word snapshot for 64-bit reads, one per set
  logic       [    NUM_SETS-1:0] snap_valid;
  logic       [    NUM_SETS-1:0] snap_hit;
  logic       [      WORD_W-1:0] snap_data         [NUM_SETS];
  logic       [      FRAC_W-1:0] frac_snap_r;
  logic                          snap_match;
  logic       [      WORD_W-1:0] snap_data_sel;

  // Access on the path
  logic       [     GROUP_W-1:0] req_group;
  logic                          req_high;
  logic                          req_ptp;
  logic       [    NUM_SETS-1:0] req_set;
  logic                          req_reg64;
  logic                          apb_on_path;
  logic                          apb_read;

  // Answers
  logic                          own_hit;
  logic                          own_group;
  logic       [GROUP_DATA_W-1:0] own_rdata;
  logic                          rsp_hit;
  logic       [GROUP_DATA_W-1:0] rsp_rdata;
  logic       [      WORD_W-1:0] prdata_r;
  logic       [      WORD_W-1:0] prdata_nxt;
  logic                          pslverr_r;
  logic       [GROUP_DATA_W-1:0] dg_rdata_r;

  // Registers held here
  ctrl_t                         ctrl_r;
  ctrl_t                         ctrl_nxt;
  logic                          own_write;
  logic       [     NUM_IRQ-1:0] strb_low;
  logic       [     NUM_IRQ-1:0] strb_high;
  logic       [     NUM_IRQ-1:0] irq_clear;
  logic       [     NUM_IRQ-1:0] irq_enable_mask;
  logic       [     NUM_IRQ-1:0] irq_status;
  logic       [     NUM_IRQ-1:0] irq_enable;

  // Decode the APB address
  assign apb_group = i_paddr[11:3];
  assign apb_high = i_paddr[2];
  assign apb_ptp = PTP_EN & is_ptp_reg64(apb_group);
  assign apb_set = {apb_ptp, ~apb_ptp};
  assign apb_reg64 = is_reg64(apb_group) | apb_ptp;
  assign apb_stage = i_pwrite & apb_reg64 & ~apb_high;
  assign stage_match = |(stage_hit & apb_set);
  assign apb_commit = i_pwrite & apb_reg64 & apb_high & stage_match;
  assign stage_data_sel = apb_ptp ? stage_data[SET_PTP] : stage_data[SET_MAIN];
  assign stage_strb_sel = apb_ptp ? stage_strb[SET_PTP] : stage_strb[SET_MAIN];

  // Build the APB access, a high-word write carrying the staged low word
  always_comb begin
    apb_req      = '0;
    apb_req.rd   = ~i_pwrite;
    apb_req.wr   = i_pwrite & ~apb_stage;
    apb_req.addr = i_paddr[11:2];

    // Zero the unwritten bytes
    // Units take the write data of the path without their strobes, so that no
    // mask sits in front of their carry chains. The staged low word is zeroed
    // as it is staged.
    for (int b = 0; b < STRB_W; b++) begin
      pwdata_written[8*b+:8] = i_pstrb[b] ? i_pwdata[8*b+:8] : 8'h00;
    end
    apb_req.wdata = apb_high ? {pwdata_written, apb_commit ? stage_data_sel : {WORD_W{1'b0}}}
        : {{WORD_W{1'b0}}, pwdata_written};
    if (!apb_high) begin
      apb_req.wstrb = {{STRB_W{1'b0}}, i_pstrb};
    end else if (apb_commit) begin
      apb_req.wstrb = {i_pstrb, stage_strb_sel};
    end else begin
      apb_req.wstrb = {i_pstrb, {STRB_W{1'b0}}};
    end
    apb_req.dg = 1'b0;
  end

  // Give the datagram engine the path first
  assign dg_active = i_dg_req.rd | i_dg_req.wr;
  assign apb_start = ((state_r == APB_IDLE) & i_psel) | (state_r == APB_WAIT);
  assign apb_issue = apb_start & ~dg_active;

  always_comb begin
    req_nxt    = apb_req;
    req_nxt.rd = apb_req.rd & apb_issue;
    req_nxt.wr = apb_req.wr & apb_issue;
    if (dg_active) begin
      req_nxt    = i_dg_req;
      req_nxt.dg = 1'b1;

      // Zero the unwritten bytes
      for (int b = 0; b < 2 * STRB_W; b++) begin
        if (!i_dg_req.wstrb[b]) req_nxt.wdata[8*b+:8] = 8'h00;
      end
    end
  end

  // Step the host port
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      APB_IDLE: begin
        if (i_psel) begin
          state_nxt = apb_issue ? APB_ACCESS : APB_WAIT;
        end
      end
      APB_WAIT: begin
        if (apb_issue) begin
          state_nxt = APB_ACCESS;
        end
      end
      APB_ACCESS: state_nxt = APB_DONE;
      default: state_nxt = APB_IDLE;
    endcase
  end

  // Decode the access on the path
  assign req_group = req_r.addr[11:3];
  assign req_high = req_r.addr[2];
  assign req_ptp = PTP_EN & is_ptp_reg64(req_group);
  assign req_set = {req_ptp, ~req_ptp};
  assign req_reg64 = is_reg64(req_group) | req_ptp;
  assign apb_on_path = state_r == APB_ACCESS;
  assign apb_read = apb_on_path & req_r.rd;
  assign snap_match = |(snap_hit & req_set);
  assign snap_data_sel = req_ptp ? snap_data[SET_PTP] : snap_data[SET_MAIN];

  // Answer for the registers held here
  // A group read at an unmapped word still returns the group's mapped word.
  assign own_group = req_group inside {REG_ID[11:3], REG_IRQ_STATUS[11:3], REG_SYSTIME_LO[11:3],
                                       REG_SYSTIME_FRAC[11:3]};

  always_comb begin
    case (req_r.addr)
      REG_ID[11:2],
      REG_CTRL[11:2],
      REG_IRQ_STATUS[11:2],
      REG_IRQ_ENABLE[11:2],
      REG_SYSTIME_LO[11:2],
      REG_SYSTIME_HI[11:2],
      REG_SYSTIME_FRAC[11:2]:
      own_hit = 1'b1;
      default: own_hit = 1'b0;
    endcase
  end

  always_comb begin
    own_rdata = '0;
    if (own_group) begin
      case (req_group)
        REG_ID[11:3]: own_rdata = {{(WORD_W - CTRL_W) {1'b0}}, ctrl_r, ID_VALUE};
        REG_IRQ_STATUS[11:3]: begin
          own_rdata = {{IRQ_PAD_W{1'b0}}, irq_enable, {IRQ_PAD_W{1'b0}}, irq_status};
        end
        REG_SYSTIME_LO[11:3]: own_rdata = i_time.ns;
        REG_SYSTIME_FRAC[11:3]: begin
          own_rdata = {{WORD_W{1'b0}}, req_r.dg ? i_time.frac : frac_snap_r};
        end
        default: own_rdata = '0;
      endcase
    end
  end

  // Merge the unit answers
  always_comb begin
    rsp_hit   = own_hit;
    rsp_rdata = own_rdata;
    for (int s = 0; s < NUM_SLAVES; s++) begin
      rsp_hit   = rsp_hit | i_reg_rsp[s].hit;
      rsp_rdata = rsp_rdata | i_reg_rsp[s].rdata;
    end
  end

  // Pick the APB word, a high-word read taking its snapshot
  always_comb begin
    if (!req_high) begin
      prdata_nxt = rsp_rdata[WORD_W-1:0];
    end else if (snap_match) begin
      prdata_nxt = snap_data_sel;
    end else begin
      prdata_nxt = rsp_rdata[GROUP_DATA_W-1:WORD_W];
    end
  end

  // Write the registers held here, from the host only
  always_comb begin
    for (int i = 0; i < NUM_IRQ; i++) begin
      strb_low[i]  = req_r.wstrb[i>>3];
      strb_high[i] = req_r.wstrb[STRB_W+(i>>3)];
    end
  end

  assign own_write = req_r.wr & ~req_r.dg;

  always_comb begin
    irq_clear       = '0;
    irq_enable_mask = '0;
    if (own_write && req_r.addr == REG_IRQ_STATUS[11:2]) begin
      irq_clear = req_r.wdata[NUM_IRQ-1:0] & strb_low;
    end
    if (own_write && req_r.addr == REG_IRQ_ENABLE[11:2]) begin
      irq_enable_mask = strb_high;
    end
  end

  always_comb begin
    ctrl_nxt = ctrl_r;
    if (own_write && req_r.addr == REG_CTRL[11:2] && req_r.wstrb[STRB_W]) begin
      ctrl_nxt = ctrl_t'(req_r.wdata[WORD_W+:CTRL_W]);
    end
  end

  // Update the control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= APB_IDLE;
      req_r.rd      <= 1'b0;
      req_r.wr      <= 1'b0;
      req_r.addr    <= '0;
      req_r.wstrb   <= '0;
      req_r.dg      <= 1'b0;
      frac_snap_r   <= '0;
      pslverr_r     <= 1'b0;
      ctrl_r        <= '0;
    end else begin
      state_r     <= state_nxt;
      req_r.rd    <= req_nxt.rd;
      req_r.wr    <= req_nxt.wr;
      req_r.addr  <= req_nxt.addr;
      req_r.wstrb <= req_nxt.wstrb;
      req_r.dg    <= req_nxt.dg;
      ctrl_r      <= ctrl_nxt;

      if (apb_read && !req_high && req_group == REG_SYSTIME_LO[11:3]) begin
        frac_snap_r <= i_time.frac;
      end

      if (apb_on_path) begin
        pslverr_r <= (req_r.rd | req_r.wr) & ~rsp_hit;
      end
    end

    // Write data needs no reset, every access carries its own
    req_r.wdata <= req_nxt.wdata;
  end

  // Load the data registers, qualified by the control state
  always_ff @(posedge i_clk) begin
    if (apb_on_path) begin
      prdata_r <= prdata_nxt;
    end

    if (req_r.rd && req_r.dg) begin
      dg_rdata_r <= rsp_rdata;
    end
  end

  // Keep the staging and snapshot of each set
  // Each set is touched only by host accesses to its own registers, so the PTP
  // stack and the DC driver cannot tear each other's 64-bit accesses.
  for (genvar s = 0; s < NUM_SETS; s++) begin : g_set
    if (s == SET_MAIN || PTP_EN) begin : g_built
      // Tag the PTP set's group within the PTP block alone, which is all it holds
      localparam int TAG_W = s == SET_PTP ? GROUP_W - $bits(PTP_BLOCK) : GROUP_W;

      logic               stage_valid_r;
      logic [  TAG_W-1:0] stage_group_r;
      logic [ WORD_W-1:0] stage_data_r;
      logic [ STRB_W-1:0] stage_strb_r;
      logic               snap_valid_r;
      logic [  TAG_W-1:0] snap_group_r;
      logic [ WORD_W-1:0] snap_data_r;

      // Stage a low word, consume it with its high word
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          stage_valid_r <= 1'b0;
          snap_valid_r  <= 1'b0;
        end else begin
          if (apb_issue && apb_stage && apb_set[s]) begin
            stage_valid_r <= 1'b1;
          end else if (apb_issue && apb_commit && apb_set[s]) begin
            stage_valid_r <= 1'b0;
          end

          // Snapshot on a low-word read, release on the matching high-word read
          if (apb_read && !req_high && req_reg64 && req_set[s]) begin
            snap_valid_r <= 1'b1;
          end else if (apb_read && req_high && snap_match && req_set[s]) begin
            snap_valid_r <= 1'b0;
          end
        end
      end

      // Load the data registers, qualified by the valid flags
      always_ff @(posedge i_clk) begin
        if (apb_issue && apb_stage && apb_set[s]) begin
          stage_group_r <= apb_group[TAG_W-1:0];
          stage_data_r  <= pwdata_written;
          stage_strb_r  <= i_pstrb;
        end

        if (apb_read && !req_high && req_reg64 && req_set[s]) begin
          snap_group_r <= req_group[TAG_W-1:0];
          snap_data_r  <= rsp_rdata[GROUP_DATA_W-1:WORD_W];
        end
      end

      assign stage_valid[s] = stage_valid_r;
      assign stage_hit[s]   = stage_valid_r & (stage_group_r == apb_group[TAG_W-1:0]);
      assign stage_data[s]  = stage_data_r;
      assign stage_strb[s]  = stage_strb_r;
      assign snap_valid[s]  = snap_valid_r;
      assign snap_hit[s]    = snap_valid_r & (snap_group_r == req_group[TAG_W-1:0]);
      assign snap_data[s]   = snap_data_r;
    end else begin : g_removed
      assign stage_valid[s] = 1'b0;
      assign stage_hit[s]   = 1'b0;
      assign stage_data[s]  = '0;
      assign stage_strb[s]  = '0;
      assign snap_valid[s]  = 1'b0;
      assign snap_hit[s]    = 1'b0;
      assign snap_data[s]   = '0;
    end
  end

  // Collect the interrupt events
  odc_irq #(
      .BUILT(IRQ_BUILT)
  ) u_irq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event      (i_irq_event),
      .i_clear      (irq_clear),
      .i_enable_mask(irq_enable_mask),
      .i_enable_data(req_r.wdata[WORD_W+:NUM_IRQ]),
      .o_status     (irq_status),
      .o_enable     (irq_enable),
      .o_irq        (o_irq)
  );

  // Drive the outputs, the response held low in every clock of reset
  assign o_reg_req  = req_r;
  assign o_dg_rdata = dg_rdata_r;
  assign o_prdata   = prdata_r;
  assign o_pready   = (state_r == APB_DONE) & i_rst_n;
  assign o_pslverr  = pslverr_r & o_pready;
  assign o_ctrl     = ctrl_r;

  // Ignore the protection attributes
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

`ifndef SYNTHESIS
  // verilator coverage_off
  logic                    apb_open;
  logic                    apb_write;
  logic                    path_busy;
  logic [            11:2] dg_addr_q;
  logic [GROUP_DATA_W-1:0] written_mask;

  assign apb_open  = i_psel && !(i_penable && o_pready);
  assign apb_write = apb_open && i_pwrite;
  assign path_busy = req_r.rd || req_r.wr;

  // Spread the strobes over their bytes
  for (genvar b = 0; b < GROUP_DATA_W / 8; b++) begin : g_written_mask
    assign written_mask[8*b+:8] = {8{req_r.wstrb[b]}};
  end

  // Keep the datagram address for the path check
  always_ff @(posedge i_clk) begin
    dg_addr_q <= i_dg_req.addr;
  end

  // Keep the antecedents of the next-clock checks, cleared in reset as
  // disable iff ends their attempts, and the APB inputs of the clock before
  logic                       sva_setup_r;
  logic                       sva_open_r;
  logic                       sva_write_r;
  logic                       sva_dg_active_r;
  logic                       sva_host_waits_r;
  logic [ $bits(i_paddr)-1:0] sva_paddr_prev_r;
  logic                       sva_pwrite_prev_r;
  logic [$bits(i_pwdata)-1:0] sva_pwdata_prev_r;
  logic [ $bits(i_pstrb)-1:0] sva_pstrb_prev_r;

  always_ff @(posedge i_clk) begin
    sva_setup_r       <= i_rst_n && i_psel && !i_penable;
    sva_open_r        <= i_rst_n && apb_open;
    sva_write_r       <= i_rst_n && apb_write;
    sva_dg_active_r   <= i_rst_n && dg_active;
    sva_host_waits_r  <= i_rst_n && state_r == APB_WAIT && dg_active;
    sva_paddr_prev_r  <= i_paddr;
    sva_pwrite_prev_r <= i_pwrite;
    sva_pwdata_prev_r <= i_pwdata;
    sva_pstrb_prev_r  <= i_pstrb;
  end

  // APB protocol
  a_apb_setup_to_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_setup_r |-> i_penable);

  a_apb_hold_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_open_r |-> i_psel);

  a_apb_hold_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_open_r |-> i_paddr === sva_paddr_prev_r);

  a_apb_hold_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_open_r |-> i_pwrite === sva_pwrite_prev_r);

  a_apb_hold_wdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_write_r |-> i_pwdata === sva_pwdata_prev_r);

  a_apb_hold_strb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_write_r |-> i_pstrb === sva_pstrb_prev_r);

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  // A transfer ends with o_pslverr exactly when no unit maps its word: the
  // words of this unit by the APB address, held through the transfer, or a
  // unit's answer to the access on the path
  logic sva_own_word;
  logic sva_unit_hit;
  logic sva_unmapped_r;

  assign sva_own_word = i_paddr[11:2] inside {REG_ID[11:2], REG_CTRL[11:2], REG_IRQ_STATUS[11:2],
                                              REG_IRQ_ENABLE[11:2], REG_SYSTIME_LO[11:2],
                                              REG_SYSTIME_HI[11:2], REG_SYSTIME_FRAC[11:2]};

  always_comb begin
    sva_unit_hit = 1'b0;
    for (int s = 0; s < NUM_SLAVES; s++) begin
      sva_unit_hit = sva_unit_hit | i_reg_rsp[s].hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == APB_ACCESS) begin
      sva_unmapped_r <= !sva_own_word && !sva_unit_hit;
    end
  end

  // One access per clock on the shared path
  a_path_host_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !req_r.dg |-> !(req_r.rd && req_r.wr));

  a_path_host_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    path_busy && !req_r.dg |-> state_r == APB_ACCESS);

  a_path_host_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == APB_ACCESS |-> !req_r.dg);

  a_path_dg_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_dg_active_r |-> req_r.dg);

  a_path_dg_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_dg_active_r |-> req_r.addr == dg_addr_q);

  a_path_host_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_host_waits_r |-> state_r == APB_WAIT);

  a_path_unwritten_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_r.wr |-> (req_r.wdata & ~written_mask) == '0);

  // Check the reset and error responses
  logic sva_reset_r;
  logic sva_reset2_r;

  always @(posedge i_clk) begin
    sva_reset_r  <= !i_rst_n;
    sva_reset2_r <= sva_reset_r;

    // No transfer completes in the two clocks after reset: one set up in the
    // first clock after it completes in the third
    if (sva_reset_r || sva_reset2_r) a_no_pready_after_reset : assert (!o_pready);

    if (i_rst_n && o_pready) a_pslverr_unmapped : assert (o_pslverr == sva_unmapped_r);
  end

  // Staging and snapshot of each set against a model of the specification's
  // rules, kept from the host accesses on the path. A staged low write is the
  // access phase with neither rd nor wr. The set of a group comes from the
  // package, so an access of one set that disturbs the other set fails here.
  logic [NUM_SETS-1:0] sva_set_of_req;
  logic                sva_host_access;
  logic                sva_req64;

  assign sva_req64 = is_reg64(req_group) || (PTP_EN && is_ptp_reg64(req_group));
  assign sva_set_of_req = (PTP_EN && is_ptp_reg64(req_group)) ? NUM_SETS'(1) << SET_PTP :
      NUM_SETS'(1) << SET_MAIN;
  assign sva_host_access = i_rst_n && state_r == APB_ACCESS;

  for (genvar s = 0; s < NUM_SETS; s++) begin : g_sva_set
    logic               sva_stage_valid_r;
    logic [GROUP_W-1:0] sva_stage_group_r;
    logic [ WORD_W-1:0] sva_stage_data_r;
    logic [ STRB_W-1:0] sva_stage_strb_r;
    logic               sva_snap_valid_r;
    logic [GROUP_W-1:0] sva_snap_group_r;
    logic [ WORD_W-1:0] sva_snap_data_r;
    logic               sva_snap_due_r;
    logic [ WORD_W-1:0] sva_snap_want_r;

    always @(posedge i_clk) begin
      sva_snap_due_r <= 1'b0;
      if (!i_rst_n) begin
        sva_stage_valid_r <= 1'b0;
        sva_snap_valid_r  <= 1'b0;
      end else begin
        if (sva_snap_due_r) a_snap_read : assert (o_prdata == sva_snap_want_r);

        // A removed set keeps nothing. The staging moves in the clock before the
        // access phase, where the model sees the access, so it is compared outside it.
        if (s != SET_MAIN && !PTP_EN) begin
          a_set_removed : assert (!stage_valid[s] && !snap_valid[s]);
        end else begin
          a_snap_flag : assert (snap_valid[s] == sva_snap_valid_r);
          if (state_r != APB_ACCESS) a_stage_flag : assert (stage_valid[s] == sva_stage_valid_r);
        end

        if (sva_host_access && sva_req64 && sva_set_of_req[s]) begin
          // Stage a low write, or check the high write against the staging
          if (!req_r.rd && !req_r.wr && !req_high) begin
            sva_stage_valid_r <= 1'b1;
            sva_stage_group_r <= req_group;
            sva_stage_data_r  <= req_r.wdata[WORD_W-1:0];
            sva_stage_strb_r  <= req_r.wstrb[STRB_W-1:0];
          end
          if (req_r.wr && req_high) begin
            if (sva_stage_valid_r && sva_stage_group_r == req_group) begin
              a_commit_staged :
              assert (req_r.wstrb[STRB_W-1:0] == sva_stage_strb_r &&
                      req_r.wdata[WORD_W-1:0] == sva_stage_data_r);
              sva_stage_valid_r <= 1'b0;
            end else begin
              a_commit_alone : assert (req_r.wstrb[STRB_W-1:0] == '0);
            end
          end
          a_low_write_held : assert (!(req_r.wr && !req_high));

          // Take a snapshot at a low read, return and release it at the high read
          if (req_r.rd && !req_high) begin
            sva_snap_valid_r <= 1'b1;
            sva_snap_group_r <= req_group;
            sva_snap_data_r  <= rsp_rdata[GROUP_DATA_W-1:WORD_W];
          end
          if (req_r.rd && req_high) begin
            sva_snap_due_r <= 1'b1;
            if (sva_snap_valid_r && sva_snap_group_r == req_group) begin
              sva_snap_want_r  <= sva_snap_data_r;
              sva_snap_valid_r <= 1'b0;
            end else begin
              sva_snap_want_r <= rsp_rdata[GROUP_DATA_W-1:WORD_W];
            end
          end
        end
      end
    end
  end
  // verilator coverage_on
`endif

endmodule
