// Otley-DC SYNC generator

module odc_sync
  import odc_pkg::*;
#(
    parameter bit SYNC1_EN = 1'b1,
    parameter bit FINE_EN  = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  systime_t               i_time,
    input  logic                   i_step,
    input  reg_req_t               i_reg_req,
    output reg_rsp_t               o_reg_rsp,
    output logic      [       1:0] o_seq_req,
    input  logic      [       1:0] i_seq_gnt,
    output seq_opnd_t [       1:0] o_seq_opnd,
    input  seq_res_t               i_seq_res,
    output logic                   o_sync0,
    output logic      [CODE_W-1:0] o_sync0_fine,
    output logic                   o_sync1,
    output logic      [CODE_W-1:0] o_sync1_fine,
    output logic                   o_irq_sync0,
    output logic                   o_irq_sync1,
    output logic                   o_irq_err,
    output logic                   o_irq_overrun
);

  localparam int BYTE_W = 8;
  localparam int WORD_W = 32;
  localparam int WORD_BYTES = WORD_W / BYTE_W;
  localparam int WIDTH_W = 18;
  localparam int WIDTH_LOW_W = 16;
  localparam int DIV_W = 16;
  localparam int MIN_WIDTH_NS = 8;

  // Cycle less width and shift, signed
  localparam int GAP_W = WORD_W + 2;

  // SYNC1 is checked after its SYNC0 target, up to a sequencer budget later
  localparam int SYNC1_MARGIN_NS = 96;

  typedef enum logic [1:0] {
    MODE_CYCLIC,
    MODE_SINGLE,
    MODE_ACK,
    MODE_RESERVED
  } mode_e;

  // Register groups of 8 bytes
  localparam logic [11:3] GRP_CTRL = REG_SYNC_CTRL[11:3];
  localparam logic [11:3] GRP_STATUS = REG_SYNC_STATUS[11:3];
  localparam logic [11:3] GRP_START = REG_SYNC0_START_LO[11:3];
  localparam logic [11:3] GRP_CYCLE = REG_SYNC0_CYCLE[11:3];
  localparam logic [11:3] GRP_SHIFT = REG_SYNC1_SHIFT[11:3];
  localparam logic [11:3] GRP_NEXT0 = REG_SYNC0_NEXT_LO[11:3];
  localparam logic [11:3] GRP_NEXT1 = REG_SYNC1_NEXT_LO[11:3];

  // Status bits
  localparam int ST_RUN0 = 0;
  localparam int ST_RUN1 = 1;
  localparam int ST_UPDATE = 2;
  localparam int ST_START_LATE = 8;
  localparam int ST_CFG_ERR = 9;
  localparam int ST_LATE0 = 10;
  localparam int ST_LATE1 = 11;
  localparam int ST_OVERRUN0 = 12;
  localparam int ST_OVERRUN1 = 13;

  // Shadow configuration
  logic        [    NS_W-1:0] start_r;
  logic        [  WORD_W-1:0] cycle_r;
  logic        [ WIDTH_W-1:0] width_r;
  logic        [  WORD_W-1:0] shift_r;
  logic        [   DIV_W-1:0] div_r;
  mode_e                      mode_r;

  // Active configuration
  mode_e                      act_mode_r;
  logic        [  WORD_W-1:0] act_cycle_r;
  logic        [ WIDTH_W-1:0] act_width_r;
  logic        [  WORD_W-1:0] act_shift_r;
  logic        [   DIV_W-1:0] act_div_r;
  logic                       update_r;
  logic                       sync1_on_r;
  logic                       first_r;
  logic                       restart_r;
  logic        [   DIV_W-1:0] index_r;

  // SYNC1 base taken from a SYNC0 target
  logic                       base_valid_r;
  logic        [    NS_W-1:0] base_r;

  // Sticky errors
  logic                       start_late_r;
  logic                       cfg_err_r;
  logic                       late0_r;
  logic                       late1_r;
  logic                       overrun0_r;
  logic                       overrun1_r;
  logic                       irq_err_r;
  logic                       irq_overrun_r;

  // Register access decode
  logic                       wr_host;
  logic                       wr_ctrl;
  logic                       wr_cmd;
  logic                       wr_status;
  logic                       wr_start;
  logic                       wr_cycle_grp;
  logic                       wr_shift_grp;
  logic        [  WORD_W-1:0] ctrl_wdata;
  logic        [  WORD_W-1:0] cmd_wdata;
  logic        [  WORD_W-1:0] status_wdata;
  logic                       ctrl_act0;
  logic                       ctrl_act1;
  mode_e                      ctrl_mode;
  logic                       cmd_update;
  logic                       cmd_ack0;
  logic                       cmd_ack1;

  // Configuration check
  mode_e                      check_mode;
  logic                       check_sync1;
  logic        [ WIDTH_W-1:0] check_span;
  logic signed [   GAP_W-1:0] check_gap0;
  logic signed [   GAP_W-1:0] check_gap1;
  logic        [ WIDTH_W-1:0] keep_span;
  logic signed [   GAP_W-1:0] keep_gap0;
  logic signed [   GAP_W-1:0] keep_gap1;
  logic                       check_ok;

  // Commands
  logic                       activate;
  logic                       deactivate;
  logic                       disable1;
  logic                       apply_update;
  logic                       refuse_update;
  logic                       start0;
  logic                       stop0;
  logic                       start1;
  logic                       stop1;
  logic                       end1;
  logic                       take_base1;
  logic                       base_held_r;
  logic                       first1_r;

  // Channel signals
  logic                       run0;
  logic                       edge0;
  logic                       overrun0;
  logic                       late0;
  logic                       new_target0;
  logic        [    NS_W-1:0] target0;
  logic                       rise0;
  logic                       free0;
  logic                       idle0;
  logic                       run1;
  logic                       edge1;
  logic                       new_target1;
  logic                       free1;
  logic                       idle1;
  logic                       overrun1;
  logic                       late1;
  logic                       rise1;
  logic        [    NS_W-1:0] target1;
  logic                       load1;
  logic        [   DIV_W-1:0] index_nxt;

  // Status and read data
  logic        [  WORD_W-1:0] ctrl_rdata;
  logic        [  WORD_W-1:0] status_rdata;
  logic                       reg_hit;
  logic        [2*WORD_W-1:0] reg_rdata;

  // Decode host writes, datagram writes are not taken here
  assign wr_host = i_reg_req.wr & ~i_reg_req.dg;
  assign wr_ctrl = wr_host & (i_reg_req.addr[11:3] == GRP_CTRL) & i_reg_req.wstrb[0];
  assign wr_cmd = wr_host & (i_reg_req.addr[11:3] == GRP_CTRL) & i_reg_req.wstrb[4];
  assign wr_status = wr_host & (i_reg_req.addr[11:3] == GRP_STATUS) & i_reg_req.wstrb[1];
  assign wr_start = wr_host & (i_reg_req.addr[11:3] == GRP_START);
  assign wr_cycle_grp = wr_host & (i_reg_req.addr[11:3] == GRP_CYCLE);
  assign wr_shift_grp = wr_host & (i_reg_req.addr[11:3] == GRP_SHIFT) & SYNC1_EN;

  assign ctrl_wdata = i_reg_req.wdata[WORD_W-1:0];
  assign cmd_wdata = i_reg_req.wdata[2*WORD_W-1:WORD_W];
  assign status_wdata = i_reg_req.wdata[WORD_W-1:0];
  assign ctrl_act0 = ctrl_wdata[0];
  assign ctrl_act1 = ctrl_wdata[1] & SYNC1_EN;
  assign ctrl_mode = mode_e'(ctrl_wdata[3:2]);
  assign cmd_update = wr_cmd & cmd_wdata[0];
  assign cmd_ack0 = wr_cmd & cmd_wdata[1];
  assign cmd_ack1 = wr_cmd & cmd_wdata[2] & SYNC1_EN;

  // Check the shadow configuration at activation and at an update
  assign check_mode = activate ? ctrl_mode : act_mode_r;
  assign check_sync1 = activate ? ctrl_act1 : sync1_on_r;
  assign check_span = (check_mode == MODE_ACK) ? WIDTH_W'(MIN_WIDTH_NS) : width_r;
  assign check_gap0 = GAP_W'(cycle_r) - GAP_W'(check_span) - GAP_W'(SYNC_GUARD_NS);
  assign check_gap1 = check_gap0 - GAP_W'(shift_r) - GAP_W'(SYNC1_MARGIN_NS);

  // At an update the pulses of the applying target keep the active width and
  // shift, so the new cycle must also leave room for them
  assign keep_span = (act_mode_r == MODE_ACK) ? WIDTH_W'(MIN_WIDTH_NS) : act_width_r;
  assign keep_gap0 = GAP_W'(cycle_r) - GAP_W'(keep_span) - GAP_W'(SYNC_GUARD_NS);
  assign keep_gap1 = keep_gap0 - GAP_W'(act_shift_r) - GAP_W'(SYNC1_MARGIN_NS);

  always_comb begin
    check_ok = 1'b1;
    if (check_mode == MODE_RESERVED) begin
      check_ok = 1'b0;
    end
    if ((check_mode != MODE_ACK) && (width_r < WIDTH_W'(MIN_WIDTH_NS))) begin
      check_ok = 1'b0;
    end
    if ((check_mode != MODE_SINGLE) && check_gap0[GAP_W-1]) begin
      check_ok = 1'b0;
    end
    if (SYNC1_EN && check_sync1) begin
      if (div_r == '0) begin
        check_ok = 1'b0;
      end
      if ((check_mode != MODE_SINGLE) && check_gap1[GAP_W-1]) begin
        check_ok = 1'b0;
      end
    end
    if (!activate && (check_mode != MODE_SINGLE)) begin
      if (keep_gap0[GAP_W-1] || (SYNC1_EN && check_sync1 && keep_gap1[GAP_W-1])) begin
        check_ok = 1'b0;
      end
    end
  end

  // Commands from SYNC_CTRL and SYNC_CMD
  assign activate      = wr_ctrl & ctrl_act0 & ~run0;
  assign deactivate    = wr_ctrl & ~ctrl_act0 & run0;
  assign disable1      = wr_ctrl & ~ctrl_act1 & sync1_on_r;
  assign apply_update  = edge0 & update_r & check_ok;
  assign refuse_update = edge0 & update_r & ~check_ok;

  // Shadow registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
      cycle_r <= '0;
      width_r <= '0;
      shift_r <= '0;
      div_r   <= DIV_W'(1);
      mode_r  <= MODE_CYCLIC;
    end else begin
      for (int b = 0; b < NS_W / BYTE_W; b++) begin
        if (wr_start && i_reg_req.wstrb[b]) begin
          start_r[BYTE_W*b+:BYTE_W] <= i_reg_req.wdata[BYTE_W*b+:BYTE_W];
        end
      end
      for (int b = 0; b < WORD_BYTES; b++) begin
        if (wr_cycle_grp && i_reg_req.wstrb[b]) begin
          cycle_r[BYTE_W*b+:BYTE_W] <= i_reg_req.wdata[BYTE_W*b+:BYTE_W];
        end
        if (wr_shift_grp && i_reg_req.wstrb[b]) begin
          shift_r[BYTE_W*b+:BYTE_W] <= i_reg_req.wdata[BYTE_W*b+:BYTE_W];
        end
      end
      for (int b = 0; b < WIDTH_LOW_W / BYTE_W; b++) begin
        if (wr_cycle_grp && i_reg_req.wstrb[WORD_BYTES+b]) begin
          width_r[BYTE_W*b+:BYTE_W] <= i_reg_req.wdata[WORD_W+BYTE_W*b+:BYTE_W];
        end
      end
      if (wr_cycle_grp && i_reg_req.wstrb[WORD_BYTES+WIDTH_LOW_W/BYTE_W]) begin
        width_r[WIDTH_W-1:WIDTH_LOW_W] <= i_reg_req.wdata[WORD_W+WIDTH_LOW_W+:WIDTH_W-WIDTH_LOW_W];
      end
      for (int b = 0; b < DIV_W / BYTE_W; b++) begin
        if (wr_shift_grp && i_reg_req.wstrb[WORD_BYTES+b]) begin
          div_r[BYTE_W*b+:BYTE_W] <= i_reg_req.wdata[WORD_W+BYTE_W*b+:BYTE_W];
        end
      end
      if (wr_ctrl) begin
        mode_r <= ctrl_mode;
      end
    end
  end

  // Active configuration, copied at activation and at an accepted update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_mode_r  <= MODE_CYCLIC;
      act_cycle_r <= '0;
      act_width_r <= '0;
      act_shift_r <= '0;
      act_div_r   <= DIV_W'(1);
    end else if ((activate && check_ok) || apply_update) begin
      if (activate) begin
        act_mode_r <= ctrl_mode;
      end
      act_cycle_r <= cycle_r;
      act_width_r <= width_r;
      act_shift_r <= SYNC1_EN ? shift_r : '0;
      act_div_r   <= SYNC1_EN ? div_r : DIV_W'(1);
    end
  end

  // Count SYNC0 targets for the SYNC1 divider
  always_comb begin
    if (restart_r || (index_r >= act_div_r - DIV_W'(1))) begin
      index_nxt = '0;
    end else begin
      index_nxt = index_r + DIV_W'(1);
    end
  end

  assign start0 = activate & check_ok;
  assign start1 = SYNC1_EN & start0 & ctrl_act1;
  assign stop0 = deactivate | (late1 & first1_r);

  // Every write of SYNC_CTRL while SYNC0 is off ends a leftover single-shot
  // SYNC1, so a reactivation with ACT1 stops and loads it in one clock
  assign stop1 = deactivate | disable1 | late1 |
                 (sync1_on_r & ~run0 & (wr_ctrl | (~base_valid_r & idle1)));
  assign end1 = stop1 | late0;

  // A base load that a step holds back goes ahead in the next clock as the
  // check that the step requested
  assign take_base1 = SYNC1_EN & sync1_on_r & base_valid_r & free1 & ~end1;
  assign load1 = start1 | (take_base1 & ~i_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r     <= 1'b0;
      sync1_on_r   <= 1'b0;
      first_r      <= 1'b0;
      first1_r     <= 1'b0;
      restart_r    <= 1'b0;
      index_r      <= '0;
      base_valid_r <= 1'b0;
      base_held_r  <= 1'b0;
    end else begin
      // Update pending until the next SYNC0 edge
      if (edge0 || deactivate || late0 || activate) begin
        update_r <= 1'b0;
      end
      if (cmd_update && (run0 || activate)) begin
        update_r <= 1'b1;
      end

      // SYNC1 starts only with SYNC0, its first target is the start plus the shift
      if (start1) begin
        sync1_on_r <= 1'b1;
      end else if (end1) begin
        sync1_on_r <= 1'b0;
      end
      if (activate) begin
        first1_r <= start1;
      end else if (late1 || new_target1 || stop1) begin
        first1_r <= 1'b0;
      end

      // Start the divider again at activation and after an update
      if (activate) begin
        first_r   <= check_ok;
        restart_r <= 1'b1;
      end
      if (apply_update) begin
        restart_r <= 1'b1;
      end
      if (late0 || new_target0) begin
        first_r <= 1'b0;
      end
      if (new_target0) begin
        index_r   <= index_nxt;
        restart_r <= 1'b0;
      end

      // Keep the SYNC0 target that SYNC1 follows
      if (new_target0 && (index_nxt == '0) && sync1_on_r && !first_r) begin
        base_valid_r <= 1'b1;
      end else if (load1 || end1 || activate) begin
        base_valid_r <= 1'b0;
      end
      base_held_r <= take_base1 & i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_target0 && (index_nxt == '0)) begin
      base_r <= target0;
    end
  end

  // Sticky status, a new event wins over a clear in the same clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_late_r  <= 1'b0;
      cfg_err_r     <= 1'b0;
      late0_r       <= 1'b0;
      late1_r       <= 1'b0;
      overrun0_r    <= 1'b0;
      overrun1_r    <= 1'b0;
      irq_err_r     <= 1'b0;
      irq_overrun_r <= 1'b0;
    end else begin
      start_late_r  <= (start_late_r & ~(wr_status & status_wdata[ST_START_LATE]))
                     | (late0 & first_r) | (late1 & first1_r);
      cfg_err_r     <= (cfg_err_r & ~(wr_status & status_wdata[ST_CFG_ERR]))
                     | (activate & ~check_ok) | refuse_update;
      late0_r <= (late0_r & ~(wr_status & status_wdata[ST_LATE0])) | (late0 & ~first_r);
      late1_r <= (late1_r & ~(wr_status & status_wdata[ST_LATE1])) | (late1 & ~first1_r);
      overrun0_r <= (overrun0_r & ~(wr_status & status_wdata[ST_OVERRUN0])) | overrun0;
      overrun1_r <= (overrun1_r & ~(wr_status & status_wdata[ST_OVERRUN1])) | overrun1;
      irq_err_r <= late0 | late1 | (activate & ~check_ok) | refuse_update;
      irq_overrun_r <= overrun0 | overrun1;
    end
  end

  // SYNC0 channel
  odc_sync_chan #(
      .JOB    (JOB_SYNC0),
      .FINE_EN(FINE_EN),
      .WIDTH_W(WIDTH_W)
  ) u_sync0 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (i_time),
      .i_step           (i_step),
      .i_load           (start0),
      .i_load_target    (start_r),
      .i_load_adv       (1'b0),
      .i_load_step      (1'b0),
      .i_stop           (stop0),
      .i_stop_keep_check(1'b0),
      .i_discard        (start0),
      .i_auto_adv       (act_mode_r != MODE_SINGLE),
      .i_single         (act_mode_r == MODE_SINGLE),
      .i_ack_mode       (act_mode_r == MODE_ACK),
      .i_ack            (cmd_ack0),
      .i_incr           (act_cycle_r),
      .i_width          (act_width_r),
      .o_req            (o_seq_req[0]),
      .i_gnt            (i_seq_gnt[0]),
      .o_opnd           (o_seq_opnd[0]),
      .i_res            (i_seq_res),
      .o_sync           (o_sync0),
      .o_fine           (o_sync0_fine),
      .o_running        (run0),
      .o_free           (free0),
      .o_idle           (idle0),
      .o_edge           (edge0),
      .o_rise           (rise0),
      .o_overrun        (overrun0),
      .o_late           (late0),
      .o_new_target     (new_target0),
      .o_target         (target0)
  );

  // SYNC1 channel
  if (SYNC1_EN) begin : g_sync1
    odc_sync_chan #(
        .JOB    (JOB_SYNC1),
        .FINE_EN(FINE_EN),
        .WIDTH_W(WIDTH_W)
    ) u_sync1 (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_time           (i_time),
        .i_step           (i_step),
        .i_load           (load1),
        .i_load_target    (activate ? start_r : base_r),
        .i_load_adv       (1'b1),
        .i_load_step      (base_held_r & ~activate),
        .i_stop           (stop1),
        .i_stop_keep_check(late0 & ~stop1),
        .i_discard        (start0),
        .i_auto_adv       (1'b0),
        .i_single         (act_mode_r == MODE_SINGLE),
        .i_ack_mode       (act_mode_r == MODE_ACK),
        .i_ack            (cmd_ack1),
        .i_incr           (act_shift_r),
        .i_width          (act_width_r),
        .o_req            (o_seq_req[1]),
        .i_gnt            (i_seq_gnt[1]),
        .o_opnd           (o_seq_opnd[1]),
        .i_res            (i_seq_res),
        .o_sync           (o_sync1),
        .o_fine           (o_sync1_fine),
        .o_running        (run1),
        .o_free           (free1),
        .o_idle           (idle1),
        .o_edge           (edge1),
        .o_rise           (rise1),
        .o_overrun        (overrun1),
        .o_late           (late1),
        .o_new_target     (new_target1),
        .o_target         (target1)
    );
  end else begin : g_no_sync1
    logic unused_sync1;

    assign unused_sync1  = ^{i_seq_gnt[1], base_r, cmd_ack1, start1, first1_r, act_shift_r};
    assign o_seq_req[1]  = 1'b0;
    assign o_seq_opnd[1] = '0;
    assign o_sync1       = 1'b0;
    assign o_sync1_fine  = '0;
    assign run1          = 1'b0;
    assign free1         = 1'b0;
    assign idle1         = 1'b1;
    assign rise1         = 1'b0;
    assign overrun1      = 1'b0;
    assign late1         = 1'b0;
    assign target1       = '0;
    assign edge1         = 1'b0;
    assign new_target1   = 1'b0;
  end

  // Reads have no side effect, and only the signs of the SYNC1 gaps and the
  // low bits of the control words are used
  logic unused_bits;

  assign unused_bits = ^{i_reg_req.rd, ctrl_wdata[WORD_W-1:4], cmd_wdata[WORD_W-1:3],
                         check_gap1[GAP_W-2:0], keep_gap1[GAP_W-2:0], free0, idle0, run1, edge1,
                         new_target1};

  // Register read
  assign ctrl_rdata = WORD_W'({mode_r, sync1_on_r, run0});

  always_comb begin
    status_rdata                = '0;
    status_rdata[ST_RUN0]       = run0;
    status_rdata[ST_RUN1]       = sync1_on_r;
    status_rdata[ST_UPDATE]     = update_r;
    status_rdata[ST_START_LATE] = start_late_r;
    status_rdata[ST_CFG_ERR]    = cfg_err_r;
    status_rdata[ST_LATE0]      = late0_r;
    status_rdata[ST_LATE1]      = late1_r;
    status_rdata[ST_OVERRUN0]   = overrun0_r;
    status_rdata[ST_OVERRUN1]   = overrun1_r;
  end

  always_comb begin
    reg_hit   = 1'b1;
    reg_rdata = '0;
    case (i_reg_req.addr[11:3])
      GRP_CTRL:  reg_rdata = {WORD_W'(0), ctrl_rdata};
      GRP_STATUS: begin
        reg_hit   = ~i_reg_req.addr[2];
        reg_rdata = {WORD_W'(0), status_rdata};
      end
      GRP_START: reg_rdata = start_r;
      GRP_CYCLE: reg_rdata = {(WORD_W - WIDTH_W)'(0), width_r, cycle_r};
      GRP_SHIFT: reg_rdata = SYNC1_EN ? {(WORD_W - DIV_W)'(0), div_r, shift_r} : '0;
      GRP_NEXT0: reg_rdata = target0;
      GRP_NEXT1: reg_rdata = target1;
      default: begin
        reg_hit   = 1'b0;
        reg_rdata = '0;
      end
    endcase
  end

  assign o_reg_rsp.hit   = reg_hit;
  assign o_reg_rsp.rdata = reg_rdata;

  assign o_irq_sync0     = rise0;
  assign o_irq_sync1     = rise1;
  assign o_irq_err       = irq_err_r;
  assign o_irq_overrun   = irq_overrun_r;

`ifndef SYNTHESIS
  // verilator coverage_off
  // Without SYNC1, ACT1 and the SYNC1 bits of SYNC_STATUS read as zero
  if (!SYNC1_EN) begin : g_assert_no_sync1
    localparam logic [WORD_W-1:0] SVA_SYNC1_STATUS =
        (WORD_W'(1) << ST_RUN1) | (WORD_W'(1) << ST_LATE1) | (WORD_W'(1) << ST_OVERRUN1);

    a_sync1_off_when_removed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_reg_req.addr[11:3] != GRP_CTRL) || !o_reg_rsp.rdata[1]) &&
      ((i_reg_req.addr[11:3] != GRP_STATUS) ||
       ((o_reg_rsp.rdata[WORD_W-1:0] & SVA_SYNC1_STATUS) == '0)));
  end

  a_base_follows_sync1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load1 && !start1 |-> sync1_on_r && base_valid_r && !first1_r);

  // Drive the channels as their proofs assume
  a_start0_loads_stopped_sync0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start0 |-> !run0 && !stop0);

  a_start0_stops_running_sync1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start0 |-> !(late0 && !stop1) && (!run1 || stop1));

  a_sync1_load_of_free_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load1 && !start0 |->
    run1 && free1 && !stop1 && !late0 && !i_step && (act_mode_r != MODE_SINGLE));

  // SYNC1 starts only together with SYNC0: SYNC1 runs first in the clock in
  // which SYNC0 does
  logic sva_run0_q;
  logic sva_sync1_q;

  always_ff @(posedge i_clk) begin
    sva_run0_q  <= run0;
    sva_sync1_q <= sync1_on_r;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && sync1_on_r && !sva_sync1_q) begin
      a_sync1_starts_with_sync0 : assert (run0 && !sva_run0_q);
    end
  end

  a_one_pending_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_update |-> edge0 && run0);

  // A write of SYNC_CTRL while SYNC0 is off leaves SYNC1 low from the next
  // clock with code 0, also when it activates SYNC1 again
  a_write_drops_leftover_sync1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ctrl && !run0 |=> !o_sync1 && (o_sync1_fine == '0));

  a_held_base_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    base_held_r && !end1 && !i_step |-> load1 && !start1);
  // verilator coverage_on
`endif

endmodule
