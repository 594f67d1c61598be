// Otley-DC time-datagram engine

module odc_dgram
  import odc_pkg::*;
#(
    parameter  bit GBE_EN       = 1'b1,
    parameter  bit RING_EN      = 1'b1,
    parameter  bit PTP_EN       = 1'b1,
    localparam int DG_ADDR_W    = 12,
    localparam int BYTE_W       = 8,
    localparam int WORD_W       = 32,
    localparam int GROUP_DATA_W = 2 * WORD_W
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_sof,
    input  logic                         i_sof_gbe,
    input  logic                         i_dg_valid,
    input  logic      [   DG_ADDR_W-1:0] i_dg_addr,
    input  logic                         i_dg_read,
    input  logic                         i_dg_write,
    input  logic      [      BYTE_W-1:0] i_dg_wdata,
    output logic      [      BYTE_W-1:0] o_dg_rdata,
    output logic                         o_dg_rvalid,
    input  logic                         i_dg_frame_end,
    input  logic                         i_dg_frame_ok,
    input  logic                         i_dg_frame_circ,
    input  logic      [   MAX_PORTS-1:0] i_rev,
    input  logic      [   MAX_PORTS-1:0] i_port_speed,
    input  logic                         i_stale_event,
    input  logic                         i_arm_start,
    input  ctrl_t                        i_ctrl,
    input  logic                         i_step,
    input  reg_req_t                     i_reg_req,
    output reg_rsp_t                     o_reg_rsp,
    output reg_req_t                     o_dg_req,
    input  logic      [GROUP_DATA_W-1:0] i_dg_rdata,
    output logic                         o_seq_req,
    input  logic                         i_seq_gnt,
    output seq_opnd_t                    o_seq_opnd,
    input  seq_res_t                     i_seq_res,
    output logic      [      WORD_W-1:0] o_delay,
    output logic      [        NS_W-1:0] o_offset,
    output logic                         o_tdiff_valid,
    output logic      [      WORD_W-1:0] o_tdiff,
    output logic                         o_irq_tdiff,
    output logic                         o_irq_err,
    input  logic                         i_pair_dg,
    output pair_arm_t                    o_pair_arm
);

  // Bytes, words and lanes
  localparam int WORD_BYTES = WORD_W / BYTE_W;
  localparam int NS_BYTES = NS_W / BYTE_W;
  localparam int LANE_W = $clog2(NS_BYTES);
  localparam int WORD_LANE_W = $clog2(WORD_BYTES);

  localparam int COUNT_W = 16;
  localparam int SPACE_W = 6;
  localparam logic [SPACE_W-1:0] SPACE_MIN = SPACE_W'(SEQ_BUDGET);
  localparam logic [SPACE_W-1:0] DELIVER_AT = SPACE_W'(SEQ_BUDGET + 1);

  // Result fields of the sequencer
  localparam logic [1:0] SEL_COMP = 2'd1;
  localparam int FLAG_RANGE = 0;

  // Address fields of a group and a word
  localparam int ADDR_MSB = DG_ADDR_W - 1;
  localparam int GROUP_LSB = LANE_W;
  localparam int WORD_LSB = WORD_LANE_W;
  localparam logic [ADDR_MSB:GROUP_LSB] GROUP_TIME = REG_SYSTIME_LO[ADDR_MSB:GROUP_LSB];
  localparam logic [ADDR_MSB:GROUP_LSB] GROUP_DELAY = REG_DELAY[ADDR_MSB:GROUP_LSB];
  localparam logic [ADDR_MSB:GROUP_LSB] GROUP_OFFSET = REG_OFFSET_LO[ADDR_MSB:GROUP_LSB];
  localparam logic [ADDR_MSB:GROUP_LSB] GROUP_STATUS = REG_DG_STATUS[ADDR_MSB:GROUP_LSB];

  localparam logic [TS_FRAC_W-1:0] HALF_NS = {1'b1, (TS_FRAC_W - 1)'(0)};
  localparam logic [NS_BYTES-1:0] FOUR_BYTES = NS_BYTES'({WORD_BYTES{1'b1}});

  // DG_STATUS fields
  localparam int ST_NOT_READY = 0;
  localparam int ST_SPACING = 1;
  localparam int ST_BAD_FRAME = 2;
  localparam int ST_ABORT = 3;
  localparam int ST_PARTIAL = 4;
  localparam int ST_STALE = 5;
  localparam int ST_RANGE = 6;
  localparam int ST_IGNORED = 7;
  localparam int ST_SPEED = 8;
  localparam int ST_CIRC = 9;
  localparam int ST_OLD_DELAY = 10;
  localparam int ST_W = 11;
  localparam int ST_DELAY_STALE = 16;

  // SPEED is left out of a build without gigabit ports, CIRC and OLD_DELAY out
  // of one without the ring support
  localparam logic [ST_W-1:0] ST_BUILT = {RING_EN, RING_EN, GBE_EN, 8'hFF};

  // Read pipeline kinds
  typedef enum logic [1:0] {
    RD_ZERO,
    RD_TIME,
    RD_SNAP
  } rd_kind_e;

  typedef struct packed {
    logic              valid;
    rd_kind_e          kind;
    logic [LANE_W-1:0] lane;
  } rd_stage_t;

  // Frame context
  logic                           frame_open_r;
  logic                           frame_job_r;
  logic                           no_time_r;
  logic                           comp_valid_r;
  logic      [          TS_W-1:0] comp_r;
  logic                           stale_r;
  logic      [       SPACE_W-1:0] since_sof_r;
  logic      [       SPACE_W-1:0] since_end_r;

  // Collected reference bytes
  logic      [          NS_W-1:0] ref_ns_r;
  logic      [      NS_BYTES-1:0] ref_mask_r;

  // Read pipeline and snapshot
  rd_stage_t                      stage1_r;
  rd_stage_t                      stage2_r;
  rd_stage_t                      stage3_r;
  logic      [ADDR_MSB:GROUP_LSB] snap_group_r;
  logic                           snap_valid_r;
  logic                           rvalid_r;
  logic      [        BYTE_W-1:0] rdata_r;

  // Time difference job, its result held in comp_r until delivery
  logic                           tdiff_req_r;
  logic                           tdiff_run_r;
  logic                           tdiff_wait_r;
  logic                           tdiff_held_r;
  logic                           tdiff_stale_r;
  logic                           tdiff_range_r;
  logic                           tdiff_four_r;

  // Speed of the open frame against the speed DELAY was written for
  logic                           delay_write;
  logic                           speed_differs;
  logic                           tdiff_speed;

  // Ring checks of the reference write
  logic                           delay_host_write;
  logic                           delay_commit;
  logic                           circ_differs;
  logic                           ring_speed_differs;
  logic                           speed_drop_rev;
  logic                           delay_stale;
  logic                           tdiff_circ;
  logic                           tdiff_old_delay;

  // Registers
  logic      [        WORD_W-1:0] delay_r;
  logic      [          NS_W-1:0] offset_r;
  logic      [        WORD_W-1:0] time_diff_r;
  logic      [          ST_W-1:0] status_r;
  logic      [       COUNT_W-1:0] ignored_r;
  logic                           irq_err_r;

  // Sequencer results
  logic                           res_frame;
  logic                           res_frame_last;
  logic                           res_comp;
  logic                           res_tdiff;
  logic      [        WORD_W-1:0] res_saturated;

  // Frame events
  logic                           sof_take;
  logic                           sof_abort;
  logic                           sof_early;
  logic                           sof_no_time;
  logic                           end_take;
  logic                           end_good;
  logic                           end_early;

  // Byte decode
  logic      [        LANE_W-1:0] lane;
  logic      [ADDR_MSB:GROUP_LSB] byte_group;
  logic                           byte_take;
  logic                           byte_early;
  logic                           byte_rd;
  logic                           byte_wr;
  logic                           is_time;
  logic                           is_delay;
  logic                           is_offset;
  logic                           is_ring;
  logic                           is_arm;
  logic                           is_pair_arm;
  logic                           rd_time;
  logic                           rd_snap_new;
  logic                           rd_snap_old;
  logic                           wr_time;
  logic                           wr_delay;
  logic                           wr_offset;
  logic                           wr_ring;
  logic                           wr_arm;
  logic                           wr_pair_arm;
  logic                           wr_ignored;

  // Path accesses of a new frame dropped while commits wait
  logic                           access_drop;
  logic                           rd_group;
  logic                           arm_forward;

  // Inserted time byte
  logic                           time_late;
  logic      [        BYTE_W-1:0] time_byte;

  // Reference write
  logic      [      NS_BYTES-1:0] ref_mask_end;
  logic                           ref_four;
  logic                           ref_eight;
  logic                           ref_done;
  logic                           ref_partial;
  logic                           tdiff_start;
  logic                           tdiff_lost;
  logic                           tdiff_stale;
  logic                           tdiff_busy;

  // Difference delivery
  logic                           tdiff_due;
  logic                           tdiff_keep;
  logic                           tdiff_raise;
  logic                           tdiff_too_late;
  logic                           tdiff_step_drop;
  logic                           tdiff_sof_drop;

  // Errors and register access
  logic      [          ST_W-1:0] err_set;
  logic                           unused_inputs;
  logic      [ADDR_MSB:GROUP_LSB] group;
  logic                           reg_wr;
  logic      [          ST_W-1:0] status_clear;
  logic                           ignored_clear;

  // Read pipeline input
  rd_stage_t                      stage_in;

  // Decode sequencer results
  assign res_frame      = i_seq_res.valid && i_seq_res.job == JOB_FRAME;
  assign res_frame_last = res_frame && i_seq_res.last;
  assign res_comp       = res_frame && i_seq_res.sel == SEL_COMP && !no_time_r;
  assign res_tdiff      = i_seq_res.valid && i_seq_res.job == JOB_TDIFF && i_seq_res.last;

  // Saturate the difference to {ns[23:0], frac[7:0]}
  always_comb begin
    if (!i_seq_res.flag[FLAG_RANGE]) begin
      res_saturated = i_seq_res.value[WORD_W-1:0];
    end else if (i_seq_res.value[TS_W-1]) begin
      res_saturated = {1'b1, (WORD_W - 1)'(0)};
    end else begin
      res_saturated = {1'b0, {(WORD_W - 1) {1'b1}}};
    end
  end

  // Decode frame events
  assign sof_take = i_sof;
  assign sof_abort = i_sof && frame_open_r;
  assign sof_early = i_sof && since_end_r < SPACE_MIN;
  assign sof_no_time = i_sof && frame_job_r && !res_frame_last;
  assign end_take = i_dg_frame_end && frame_open_r && !i_sof;
  assign end_good = end_take && i_dg_frame_ok;
  assign end_early = end_good && since_sof_r < SPACE_MIN;

  // Decode the byte
  assign lane = i_dg_addr[LANE_W-1:0];
  assign byte_group = i_dg_addr[ADDR_MSB:GROUP_LSB];
  assign byte_take = i_dg_valid && frame_open_r;
  assign byte_early = byte_take && (since_sof_r < SPACE_MIN || i_sof);
  assign byte_rd = byte_take && i_dg_read;
  assign byte_wr = byte_take && i_dg_write;
  assign is_time = byte_group == GROUP_TIME;
  assign is_delay = i_dg_addr[ADDR_MSB:WORD_LSB] == REG_DELAY[ADDR_MSB:WORD_LSB];
  assign is_offset = byte_group == GROUP_OFFSET;
  assign is_ring = RING_EN && i_dg_addr[ADDR_MSB:WORD_LSB] == REG_RING[ADDR_MSB:WORD_LSB];
  assign is_arm = i_dg_addr[ADDR_MSB:WORD_LSB] == REG_RX_ARM[ADDR_MSB:WORD_LSB];
  assign is_pair_arm = PTP_EN && i_pair_dg && i_dg_addr == REG_PAIR_ARM;
  assign rd_time = byte_rd && is_time;
  assign rd_snap_old = byte_rd && !is_time && snap_valid_r && snap_group_r == byte_group;
  assign rd_snap_new = byte_rd && !is_time && !rd_snap_old;
  assign wr_time = byte_wr && is_time;
  assign wr_delay = byte_wr && is_delay;
  assign wr_offset = byte_wr && is_offset;
  assign wr_ring = byte_wr && is_ring;
  assign wr_arm = byte_wr && is_arm;
  assign wr_pair_arm = byte_wr && is_pair_arm;
  assign wr_ignored = byte_wr && !is_time && !is_delay && !is_offset && !is_ring && !is_arm &&
                      !is_pair_arm;
  assign rd_group = rd_snap_new && !access_drop;
  assign arm_forward = wr_arm && !access_drop;

  // Inserted time byte, taken late in the pipeline to leave the frame job more time
  assign time_late = stage3_r.valid && stage3_r.kind == RD_TIME && !comp_valid_r;
  assign time_byte = comp_valid_r ? comp_r[TS_FRAC_W+BYTE_W*stage3_r.lane+:BYTE_W] : '0;

  // Reference write at the frame end, with a byte of the same clock
  assign tdiff_busy = tdiff_wait_r || tdiff_req_r || tdiff_run_r;
  assign ref_mask_end = wr_time ? ref_mask_r | (NS_BYTES'(1) << lane) : ref_mask_r;
  assign ref_four = ref_mask_end == FOUR_BYTES;
  assign ref_eight = ref_mask_end == '1;
  assign ref_done = end_good && (ref_four || ref_eight);
  assign ref_partial = end_good && !ref_four && !ref_eight && |ref_mask_end;
  assign tdiff_stale = ref_done && (stale_r || i_step);
  assign tdiff_lost = ref_done && !tdiff_stale && (!comp_valid_r || tdiff_busy);

  // Drops of the speed record and the ring checks, each with its own bit
  assign speed_drop_rev = ref_done && ring_speed_differs;
  assign tdiff_speed = (ref_done && speed_differs) || speed_drop_rev;
  assign tdiff_circ = ref_done && circ_differs;
  assign tdiff_old_delay = ref_done && delay_stale;
  assign tdiff_start = ref_done && !tdiff_stale && !tdiff_lost && !tdiff_speed && !tdiff_circ &&
                       !tdiff_old_delay;

  // Deliver the difference in the fixed clock after the frame end. A frame
  // end that could restart since_end_r before then needs a start of frame
  // that drops the waiting difference first, so the counter can be shared.
  assign tdiff_due = tdiff_wait_r && since_end_r == DELIVER_AT;
  assign tdiff_keep = res_tdiff && tdiff_wait_r && !tdiff_held_r && !tdiff_due;
  assign tdiff_step_drop = tdiff_due && tdiff_held_r && (tdiff_stale_r || i_step);
  assign tdiff_too_late = tdiff_due && !tdiff_held_r;
  assign tdiff_raise = tdiff_due && tdiff_held_r && !tdiff_stale_r && !i_step;
  assign tdiff_sof_drop = tdiff_wait_r && sof_early;

  // Collect error events
  always_comb begin
    err_set = '0;
    err_set[ST_NOT_READY] = time_late || (tdiff_lost && !comp_valid_r);
    err_set[ST_SPACING] = sof_early || sof_no_time || end_early || byte_early ||
                          (tdiff_lost && comp_valid_r) || tdiff_too_late;
    err_set[ST_BAD_FRAME] = end_take && !i_dg_frame_ok;
    err_set[ST_ABORT] = sof_abort;
    err_set[ST_PARTIAL] = ref_partial;
    err_set[ST_STALE] = tdiff_stale || tdiff_step_drop;
    err_set[ST_RANGE] = tdiff_raise && tdiff_range_r;
    err_set[ST_IGNORED] = wr_ignored;
    err_set[ST_SPEED] = tdiff_speed;
    err_set[ST_CIRC] = tdiff_circ;
    err_set[ST_OLD_DELAY] = tdiff_old_delay;
  end

  // Reads have no side effects and the servo enable is not needed
  assign unused_inputs = ^{i_reg_req.rd, i_ctrl.servo_en};

  // Decode register access
  assign group = i_reg_req.addr[ADDR_MSB:GROUP_LSB];
  assign reg_wr = i_reg_req.wr;

  always_comb begin
    status_clear = '0;
    if (reg_wr && group == GROUP_STATUS) begin
      for (int b = 0; b < ST_W; b++) begin
        status_clear[b] = i_reg_req.wdata[b] && i_reg_req.wstrb[b/BYTE_W];
      end
    end
  end

  assign delay_write = reg_wr && group == GROUP_DELAY && |i_reg_req.wstrb[WORD_BYTES-1:0];
  assign delay_host_write = delay_write && !i_reg_req.dg;
  assign delay_commit = delay_write && i_reg_req.dg;

  assign ignored_clear = reg_wr && group == GROUP_STATUS && |i_reg_req.wstrb[NS_BYTES-1:WORD_BYTES];

  // Frame context and spacing counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
      frame_job_r  <= 1'b0;
      no_time_r    <= 1'b0;
      comp_valid_r <= 1'b0;
      stale_r      <= 1'b0;
      since_sof_r  <= '1;
      since_end_r  <= '1;
      ref_mask_r   <= '0;
      snap_valid_r <= 1'b0;
    end else begin
      if (since_sof_r != '1) begin
        since_sof_r <= since_sof_r + 1'b1;
      end
      if (since_end_r != '1) begin
        since_end_r <= since_end_r + 1'b1;
      end
      stale_r <= stale_r || i_step;
      if (res_frame_last) begin
        frame_job_r <= 1'b0;
      end
      if (res_comp) begin
        comp_valid_r <= 1'b1;
      end

      // Collect written bytes
      if (wr_time) begin
        ref_mask_r[lane] <= 1'b1;
      end

      // Track the group held in the snapshot
      if (rd_group) begin
        snap_valid_r <= 1'b1;
      end

      // Close the frame
      if (end_take) begin
        frame_open_r <= 1'b0;
        since_end_r  <= SPACE_W'(1);
      end

      // Open a frame, dropping whatever the previous one left
      if (sof_take) begin
        frame_open_r <= 1'b1;
        since_sof_r  <= SPACE_W'(1);
        stale_r      <= i_step;
        comp_valid_r <= 1'b0;
        frame_job_r  <= 1'b1;
        no_time_r    <= sof_no_time;
        ref_mask_r   <= '0;
        snap_valid_r <= 1'b0;
      end
    end
  end

  // Frame data, qualified by the flags above
  always_ff @(posedge i_clk) begin
    if (res_comp) begin
      comp_r <= i_seq_res.value;
    end
    if (tdiff_keep) begin
      comp_r[WORD_W-1:0] <= res_saturated;
      tdiff_range_r      <= i_seq_res.flag[FLAG_RANGE];
    end
    if (wr_time) begin
      ref_ns_r[BYTE_W*lane+:BYTE_W] <= i_dg_wdata;
    end
    if (rd_group) begin
      snap_group_r <= byte_group;
    end
    if (end_good) begin
      tdiff_four_r <= ref_four;
    end
  end

  // Read pipeline
  always_comb begin
    stage_in.valid = i_dg_valid && i_dg_read;
    stage_in.kind  = rd_time ? RD_TIME : (rd_group || rd_snap_old) ? RD_SNAP : RD_ZERO;
    stage_in.lane  = lane;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= '0;
      stage2_r <= '0;
      stage3_r <= '0;
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
    end else begin
      stage1_r <= stage_in;
      stage2_r <= stage1_r;
      stage3_r <= stage2_r;
      rvalid_r <= stage3_r.valid;
      case (stage3_r.kind)
        RD_SNAP: rdata_r <= i_dg_rdata[BYTE_W*stage3_r.lane+:BYTE_W];
        RD_TIME: rdata_r <= time_byte;
        default: rdata_r <= '0;
      endcase
    end
  end

  // Staged writes and shared-path accesses
  odc_dgram_path #(
      .RING_EN(RING_EN)
  ) u_path (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sof        (sof_take),
      .i_end_good   (end_good),
      .i_lane       (lane),
      .i_word_addr  (i_dg_addr[ADDR_MSB:WORD_LSB]),
      .i_wdata      (i_dg_wdata),
      .i_rd_group   (rd_group),
      .i_wr_arm     (arm_forward),
      .i_wr_delay   (wr_delay),
      .i_wr_offset  (wr_offset),
      .i_wr_ring    (wr_ring),
      .o_access_drop(access_drop),
      .o_dg_req     (o_dg_req)
  );

  // Time difference job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tdiff_req_r   <= 1'b0;
      tdiff_run_r   <= 1'b0;
      tdiff_wait_r  <= 1'b0;
      tdiff_held_r  <= 1'b0;
      tdiff_stale_r <= 1'b0;
    end else begin
      tdiff_stale_r <= tdiff_stale_r || i_step;
      if (tdiff_req_r && i_seq_gnt) begin
        tdiff_req_r <= 1'b0;
        tdiff_run_r <= 1'b1;
      end
      if (res_tdiff) begin
        tdiff_run_r <= 1'b0;
      end
      if (tdiff_keep) begin
        tdiff_held_r <= 1'b1;
      end
      if (tdiff_due || tdiff_sof_drop) begin
        tdiff_wait_r <= 1'b0;
        tdiff_held_r <= 1'b0;
      end
      if (tdiff_start) begin
        tdiff_req_r   <= 1'b1;
        tdiff_wait_r  <= 1'b1;
        tdiff_stale_r <= 1'b0;
      end
    end
  end

  // The upper half of b is left as collected, because a 4-byte job never reads it
  always_comb begin
    o_seq_opnd = '0;
    o_seq_opnd.a = comp_r;
    o_seq_opnd.b = {ref_ns_r, HALF_NS};
    o_seq_opnd.mode = tdiff_four_r ? odc_seq_pkg::MODE_TDIFF_FOUR : odc_seq_pkg::MODE_TDIFF_EIGHT;
  end

  assign o_seq_req = tdiff_req_r;

  // Speed record
  // Every port-0 start of frame opens a frame, so the speed of the last one is
  // also the speed of the open frame. A DELAY write in the clock of a start of
  // frame takes the speed from before it.
  if (GBE_EN) begin : g_speed
    logic sof_speed_r;
    logic delay_speed_r;
    logic delay_speed_valid_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sof_speed_r         <= 1'b0;
        delay_speed_r       <= 1'b0;
        delay_speed_valid_r <= 1'b0;
      end else begin
        if (i_sof) begin
          sof_speed_r <= i_sof_gbe;
        end
        if (delay_write) begin
          delay_speed_r       <= sof_speed_r;
          delay_speed_valid_r <= 1'b1;
        end
      end
    end

    assign speed_differs = delay_speed_valid_r && delay_speed_r != sof_speed_r;
  end else begin : g_no_speed
    logic unused_speed;
    assign unused_speed  = ^{i_sof_gbe, delay_write};
    assign speed_differs = 1'b0;
  end

  // Ring checks: circulating mark, stale delay and speeds of reversed ports
  if (RING_EN) begin : g_ring
    odc_dgram_ring #(
        .GBE_EN(GBE_EN)
    ) u_ring (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_sof             (sof_take),
        .i_end_good        (end_good),
        .i_dg_frame_circ   (i_dg_frame_circ),
        .i_rev             (i_rev),
        .i_port_speed      (i_port_speed),
        .i_stale_event     (i_stale_event),
        .i_arm_start       (i_arm_start),
        .i_delay_host_write(delay_host_write),
        .i_delay_commit    (delay_commit),
        .o_circ_differs    (circ_differs),
        .o_speed_differs   (ring_speed_differs),
        .o_delay_stale     (delay_stale)
    );
  end else begin : g_no_ring
    logic unused_ring;
    assign unused_ring = ^{i_dg_frame_circ, i_rev, i_port_speed, i_stale_event, i_arm_start,
                           delay_host_write, delay_commit};
    assign circ_differs = 1'b0;
    assign ring_speed_differs = 1'b0;
    assign delay_stale = 1'b0;
  end

  // Pair arm, staged like OFFSET and given to the pair unit at a good frame end.
  // It makes no path access, so it never waits behind the commits.
  if (PTP_EN) begin : g_pair
    logic       arm_staged_r;
    pair_mode_e arm_mode_r;
    pair_arm_t  pair_arm_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        arm_staged_r <= 1'b0;
        pair_arm_r   <= '0;
      end else begin
        // Commit with a byte of the frame-end clock
        pair_arm_r.valid <= end_good && (arm_staged_r || wr_pair_arm);
        pair_arm_r.mode  <= wr_pair_arm ? pair_mode_e'(i_dg_wdata[0]) : arm_mode_r;

        // Drop the arm at every frame end and start of frame
        if (end_take || sof_take) begin
          arm_staged_r <= 1'b0;
        end else if (wr_pair_arm) begin
          arm_staged_r <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr_pair_arm) begin
        arm_mode_r <= pair_mode_e'(i_dg_wdata[0]);
      end
    end

    assign o_pair_arm = pair_arm_r;
  end else begin : g_no_pair
    logic unused_pair;
    assign unused_pair = i_pair_dg || wr_pair_arm;
    assign o_pair_arm  = '0;
  end

  // Owned registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r     <= '0;
      offset_r    <= '0;
      time_diff_r <= '0;
      status_r    <= '0;
      ignored_r   <= '0;
      irq_err_r   <= 1'b0;
    end else begin
      // Host and committed datagram writes
      if (reg_wr && group == GROUP_DELAY) begin
        for (int b = 0; b < WORD_BYTES; b++) begin
          if (i_reg_req.wstrb[b]) begin
            delay_r[BYTE_W*b+:BYTE_W] <= i_reg_req.wdata[BYTE_W*b+:BYTE_W];
          end
        end
      end
      if (reg_wr && group == GROUP_OFFSET) begin
        for (int b = 0; b < NS_BYTES; b++) begin
          if (i_reg_req.wstrb[b]) begin
            offset_r[BYTE_W*b+:BYTE_W] <= i_reg_req.wdata[BYTE_W*b+:BYTE_W];
          end
        end
      end

      // Sticky status, set wins over clear
      status_r <= ((status_r & ~status_clear) | err_set) & ST_BUILT;

      // Ignored-write count saturates, a host write to it clears it first
      if (ignored_clear) begin
        ignored_r <= '0;
      end
      if (wr_ignored) begin
        if (ignored_clear) begin
          ignored_r <= COUNT_W'(1);
        end else if (ignored_r != '1) begin
          ignored_r <= ignored_r + 1'b1;
        end
      end

      // New time difference
      irq_err_r <= |err_set;
      if (tdiff_raise) begin
        time_diff_r <= comp_r[WORD_W-1:0];
      end
    end
  end

  // Register read data
  always_comb begin
    o_reg_rsp = '0;
    case (group)
      GROUP_DELAY: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {time_diff_r, delay_r};
      end
      GROUP_OFFSET: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = offset_r;
      end
      GROUP_STATUS: begin
        o_reg_rsp.hit = 1'b1;
        o_reg_rsp.rdata = {
          (WORD_W - COUNT_W)'(0),
          ignored_r,
          (WORD_W - ST_DELAY_STALE - 1)'(0),
          delay_stale,
          (ST_DELAY_STALE - ST_W)'(0),
          status_r
        };
      end
      default: o_reg_rsp = '0;
    endcase
  end

  assign o_dg_rdata    = rdata_r;
  assign o_dg_rvalid   = rvalid_r;
  assign o_delay       = delay_r;
  assign o_offset      = offset_r;
  assign o_tdiff_valid = tdiff_raise && !i_ctrl.reference && i_rst_n;
  assign o_tdiff       = comp_r[WORD_W-1:0];
  assign o_irq_tdiff   = tdiff_raise;
  assign o_irq_err     = irq_err_r;

`ifndef SYNTHESIS
  // verilator coverage_off

  // Byte-interface spacing, left out where a test breaks it on purpose
`ifndef ODC_SPACING_ERRORS
  a_byte_after_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sof |-> !i_dg_valid [* SEQ_BUDGET]);
  // A bad frame may end early, which sets BAD_FRAME alone
  a_end_after_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sof |-> !(i_dg_frame_end && i_dg_frame_ok) [* SEQ_BUDGET]);
  a_sof_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dg_frame_end |-> !i_sof [* SEQ_BUDGET]);
`endif

  // Fixed read latency. The reads and their lanes go down a delay line of
  // DG_RD_LATENCY clocks, so each check is a one-clock implication. The lines
  // of an antecedent are cleared in reset, as disable iff ends the open
  // attempts, and the copies that stand for $past are not.
  logic [DG_RD_LATENCY-1:0]             sva_read_pipe_r;
  logic [DG_RD_LATENCY-1:0]             sva_read_hist_r;
  logic [DG_RD_LATENCY-1:0]             sva_time_pipe_r;
  logic [DG_RD_LATENCY-1:0][LANE_W-1:0] sva_lane_pipe_r;
  logic                                 sva_comp_valid_prev_r;
  logic [         TS_W-1:0]             sva_comp_prev_r;

  always_ff @(posedge i_clk) begin
    sva_read_pipe_r <= i_rst_n ? {sva_read_pipe_r[DG_RD_LATENCY-2:0], i_dg_valid && i_dg_read} : '0;
    sva_read_hist_r <= {sva_read_hist_r[DG_RD_LATENCY-2:0], i_dg_valid && i_dg_read};
    sva_time_pipe_r <= i_rst_n ? {sva_time_pipe_r[DG_RD_LATENCY-2:0], rd_time} : '0;
    sva_lane_pipe_r <= {sva_lane_pipe_r[DG_RD_LATENCY-2:0], lane};
    sva_comp_valid_prev_r <= comp_valid_r;
    sva_comp_prev_r <= comp_r;
  end

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_read_pipe_r[DG_RD_LATENCY-1] |-> o_dg_rvalid);
  a_read_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dg_rvalid |-> sva_read_hist_r[DG_RD_LATENCY-1]);

  // A time byte is the compensated time in the clock before it leaves, or zero
  a_time_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_time_pipe_r[DG_RD_LATENCY-1] |-> o_dg_rdata == (sva_comp_valid_prev_r ? BYTE_W'(
      sva_comp_prev_r >> (TS_FRAC_W + BYTE_W * sva_lane_pipe_r[DG_RD_LATENCY-1])) : BYTE_W'(0)));

  // A stage that holds no read leaves zero behind it
  a_idle_stage_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !stage3_r.valid |-> stage3_r.kind == RD_ZERO);

  // One job at a time, held until its grant. A waiting request is kept as a
  // register, cleared in reset, in place of |=>.
  logic sva_tdiff_wait_r;

  always_ff @(posedge i_clk) begin
    sva_tdiff_wait_r <= i_rst_n && tdiff_req_r && !i_seq_gnt;
  end

  a_tdiff_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_tdiff_wait_r |-> tdiff_req_r);
  a_tdiff_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tdiff_req_r && tdiff_run_r));
  // The operands and the path data in the clock before, for the hold checks.
  // $stable as a comparison with a copy from the clock before, which each instance
  // keeps (Verilator 5.052 takes $stable in a generate loop from another instance)
  seq_opnd_t                         sva_seq_opnd_prev_r;
  logic      [$bits(i_dg_rdata)-1:0] sva_dg_rdata_prev_r;

  always_ff @(posedge i_clk) begin
    sva_seq_opnd_prev_r <= o_seq_opnd;
    sva_dg_rdata_prev_r <= i_dg_rdata;
  end

  a_tdiff_opnd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_tdiff_wait_r |-> o_seq_opnd === sva_seq_opnd_prev_r);
  a_gnt_only_on_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_gnt |-> o_seq_req);

  // A difference is raised only in the fixed clock after the frame end
  a_tdiff_fixed_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq_tdiff |-> since_end_r == DELIVER_AT);

  // Differences come at least 44 clocks apart, which the monitor relies on
  a_tdiff_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_irq_tdiff |=> !o_irq_tdiff [* SEQ_BUDGET + 1]);

  // The path holds the group of the last datagram read, which serves as the snapshot
  a_path_snapshot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      o_dg_req.rd, 2
  ) |-> i_dg_rdata === sva_dg_rdata_prev_r);

  // Only an early byte of a new frame loses its access to a waiting commit
  a_drop_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access_drop && (rd_snap_new || wr_arm) |-> byte_early);

  // A reference node never steers
  a_reference_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tdiff_valid |-> !i_ctrl.reference);

  // Speed record of the specification for the drop checks: the speed of the last
  // port-0 start of frame, and the speeds that the last DELAY write recorded
  logic                  sva_last_speed_r;
  logic                  sva_record_r;
  logic [MAX_PORTS-1:1]  sva_record_ports_r;
  logic                  sva_record_valid_r;
  logic                  sva_delay_write;
  logic                  sva_speed_want;
  logic                  sva_circ_want;

  assign sva_delay_write = i_reg_req.wr &&
      i_reg_req.addr[ADDR_MSB:WORD_LSB] == REG_DELAY[ADDR_MSB:WORD_LSB] &&
      |i_reg_req.wstrb[WORD_BYTES-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_last_speed_r   <= 1'b0;
      sva_record_r       <= 1'b0;
      sva_record_ports_r <= '0;
      sva_record_valid_r <= 1'b0;
    end else begin
      if (i_sof) sva_last_speed_r <= i_sof_gbe;
      if (sva_delay_write) begin
        sva_record_r       <= sva_last_speed_r;
        sva_record_ports_r <= i_port_speed[MAX_PORTS-1:1];
        sva_record_valid_r <= 1'b1;
      end
    end
  end

  // Drop reasons of a whole reference write at a good frame end
  assign sva_speed_want = GBE_EN && sva_record_valid_r && (sva_record_r != sva_last_speed_r ||
      (RING_EN && |(i_rev[MAX_PORTS-1:1] & (i_port_speed[MAX_PORTS-1:1] ^ sva_record_ports_r))));
  assign sva_circ_want = RING_EN && i_dg_frame_circ != |i_rev[MAX_PORTS-1:1];

  // A speed or circulating drop sets its bit, raises the error interrupt and
  // requests no job, and nothing else sets the bit. The drops and the clear
  // bits of the clock before are registers: those that open an attempt are
  // cleared in reset, the copies for $past and $rose are not.
  logic sva_speed_drop_r;
  logic sva_circ_drop_r;
  logic sva_speed_clear_r;
  logic sva_circ_clear_r;
  logic sva_speed_cause_r;
  logic sva_circ_cause_r;
  logic sva_seq_req_prev_r;

  always_ff @(posedge i_clk) begin
    sva_speed_drop_r   <= i_rst_n && ref_done && sva_speed_want;
    sva_circ_drop_r    <= i_rst_n && ref_done && sva_circ_want;
    sva_speed_clear_r  <= i_rst_n && !status_r[ST_SPEED];
    sva_circ_clear_r   <= i_rst_n && !status_r[ST_CIRC];
    sva_speed_cause_r  <= ref_done && sva_speed_want;
    sva_circ_cause_r   <= ref_done && sva_circ_want;
    sva_seq_req_prev_r <= o_seq_req;
  end

  a_speed_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_speed_drop_r |-> status_r[ST_SPEED] && o_irq_err && !(o_seq_req && !sva_seq_req_prev_r));
  a_speed_only_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_speed_clear_r && status_r[ST_SPEED] |-> sva_speed_cause_r);
  a_circ_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_circ_drop_r |-> status_r[ST_CIRC] && o_irq_err && !(o_seq_req && !sva_seq_req_prev_r));
  a_circ_only_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_circ_clear_r && status_r[ST_CIRC] |-> sva_circ_cause_r);

  // A RING commit on the path writes the high word of its group only
  logic ring_commit;
  assign ring_commit = i_reg_req.wr && i_reg_req.dg &&
      i_reg_req.addr[ADDR_MSB:WORD_LSB] == REG_RING[ADDR_MSB:WORD_LSB];

  a_ring_commit_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ring_commit |-> i_reg_req.wstrb[WORD_BYTES-1:0] == '0 && i_reg_req.wstrb != '0);

  // No difference is raised in the clock of a step
  a_tdiff_not_with_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_tdiff |-> !i_step);

  // Event checks as clocked immediate assertions. A pipe of an antecedent is
  // cleared in reset, which ends its open attempts as disable iff does.
  logic               sva_old_delay_r;
  logic               sva_old_delay_set_r;
  logic               sva_seq_req_r;
  logic               sva_ring_byte_r;
  logic               sva_ignored_clear_r;
  logic [COUNT_W-1:0] sva_ignored_r;
  logic [COUNT_W-1:0] sva_ignored_want;

  // DG_IGNORED after a RING byte: kept with the ring support, counted without it
  always_comb begin
    sva_ignored_want = sva_ignored_clear_r ? '0 : sva_ignored_r;
    if (!RING_EN && sva_ignored_want != '1) sva_ignored_want = sva_ignored_want + 1'b1;
  end

  always @(posedge i_clk) begin
    sva_old_delay_r <= i_rst_n && ref_done && delay_stale;
    sva_old_delay_set_r <= !i_rst_n || status_r[ST_OLD_DELAY];
    sva_seq_req_r <= o_seq_req;
    sva_ring_byte_r <= i_rst_n && i_dg_valid && i_dg_write && frame_open_r &&
        i_dg_addr[ADDR_MSB:WORD_LSB] == REG_RING[ADDR_MSB:WORD_LSB];
    sva_ignored_clear_r <= i_reg_req.wr && i_reg_req.addr[ADDR_MSB:GROUP_LSB] == GROUP_STATUS &&
        |i_reg_req.wstrb[NS_BYTES-1:WORD_BYTES];
    sva_ignored_r <= ignored_r;

    if (i_rst_n) begin
      // A whole reference write while DELAY_STALE is set sets OLD_DELAY, raises the
      // error interrupt and requests no job, and nothing else sets OLD_DELAY
      if (sva_old_delay_r || (!sva_old_delay_set_r && status_r[ST_OLD_DELAY]))
        a_old_delay_drop :
        assert (sva_old_delay_r && status_r[ST_OLD_DELAY] && o_irq_err &&
                !(o_seq_req && !sva_seq_req_r));

      // A RING byte is staged with the ring support and ignored and counted without it
      if (sva_ring_byte_r)
        a_ring_byte :
        assert (ignored_r == sva_ignored_want && (RING_EN || status_r[ST_IGNORED]));
    end
  end

  // Pair arm against a model of the staging: the last byte at PAIR_ARM of an
  // open frame while datagrams own the pair, dropped at every frame end and
  // start of frame, given out in the clock after a good frame end and only then
  logic       sva_pair_byte;
  logic       sva_pair_staged_r;
  logic       sva_pair_mode_r;
  logic       sva_pair_due_r;
  logic       sva_pair_want_mode_r;

  assign sva_pair_byte = PTP_EN && i_dg_valid && i_dg_write && frame_open_r && i_pair_dg &&
      i_dg_addr == REG_PAIR_ARM;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_pair_staged_r <= 1'b0;
      sva_pair_due_r    <= 1'b0;
    end else begin
      if (sva_pair_due_r) begin
        a_pair_arm_good_end :
        assert (o_pair_arm.valid && o_pair_arm.mode == pair_mode_e'(sva_pair_want_mode_r));
      end else begin
        a_pair_arm_only_good_end : assert (!o_pair_arm.valid);
      end

      sva_pair_due_r <= i_dg_frame_end && i_dg_frame_ok && frame_open_r && !i_sof &&
          (sva_pair_staged_r || sva_pair_byte);
      sva_pair_want_mode_r <= sva_pair_byte ? i_dg_wdata[0] : sva_pair_mode_r;
      if (sva_pair_byte) sva_pair_mode_r <= i_dg_wdata[0];
      if (i_sof || (i_dg_frame_end && frame_open_r)) sva_pair_staged_r <= 1'b0;
      else if (sva_pair_byte) sva_pair_staged_r <= 1'b1;
    end
  end

  // verilator coverage_on
`endif

endmodule
