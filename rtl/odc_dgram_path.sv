// Otley-DC datagram staging and path accesses

module odc_dgram_path
  import odc_pkg::*;
#(
    parameter  bit RING_EN     = 1'b1,
    localparam int DG_ADDR_W   = 12,
    localparam int BYTE_W      = 8,
    localparam int WORD_W      = 32,
    localparam int LANE_W      = 3,
    localparam int WORD_LSB    = 2,
    localparam int WORD_ADDR_W = DG_ADDR_W - WORD_LSB
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_sof,
    input  logic                       i_end_good,
    input  logic     [     LANE_W-1:0] i_lane,
    input  logic     [WORD_ADDR_W-1:0] i_word_addr,
    input  logic     [     BYTE_W-1:0] i_wdata,
    input  logic                       i_rd_group,
    input  logic                       i_wr_arm,
    input  logic                       i_wr_delay,
    input  logic                       i_wr_offset,
    input  logic                       i_wr_ring,
    output logic                       o_access_drop,
    output reg_req_t                   o_dg_req
);

  localparam int WORD_BYTES = WORD_W / BYTE_W;
  localparam int NS_BYTES = NS_W / BYTE_W;
  localparam int ADDR_MSB = DG_ADDR_W - 1;

  // Kinds of shared-path write
  typedef enum logic [1:0] {
    REQ_BYTE,
    REQ_DELAY,
    REQ_OFFSET,
    REQ_RING
  } req_kind_e;

  // Staged bytes
  logic      [     WORD_W-1:0] stage_delay_r;
  logic      [ WORD_BYTES-1:0] stage_delay_mask_r;
  logic      [       NS_W-1:0] stage_offset_r;
  logic      [   NS_BYTES-1:0] stage_offset_mask_r;
  logic      [     WORD_W-1:0] stage_ring;
  logic      [ WORD_BYTES-1:0] stage_ring_mask;
  logic                        delay_wait_r;
  logic                        offset_wait_r;
  logic                        ring_wait;
  logic                        commit_wait;
  logic                        ahead_r;

  // Path request
  logic                        req_rd_r;
  logic                        req_wr_r;
  req_kind_e                   req_kind_r;
  logic      [WORD_ADDR_W-1:0] req_addr_r;
  logic      [     BYTE_W-1:0] req_byte_r;
  logic      [     LANE_W-1:0] req_lane_r;

  logic                        delay_take;
  logic                        offset_take;
  logic                        ring_take;
  logic                        delay_sent;
  logic                        offset_sent;
  logic                        ring_sent;
  logic                        byte_access;
  logic                        delay_due;
  logic                        offset_due;
  logic                        ring_due;
  logic                        req_rd_nxt;
  logic                        req_wr_nxt;
  req_kind_e                   req_kind_nxt;
  logic      [WORD_ADDR_W-1:0] req_addr_nxt;

  // Drop a byte of a new frame while any commit of the previous frame end still
  // waits, so that each commit keeps the bytes of its own frame and the new
  // frame's commits never queue behind the old ones
  assign commit_wait = delay_wait_r || offset_wait_r || ring_wait;
  assign delay_take  = i_wr_delay && !commit_wait;
  assign offset_take = i_wr_offset && !commit_wait;
  assign ring_take   = i_wr_ring && !commit_wait;

  // Let one access of a new frame go ahead of the waiting commits, then drop the
  // new frame's accesses until the commits have gone. A read cannot be delayed
  // instead, because the read pipeline has no clock to spare.
  assign o_access_drop = commit_wait && ahead_r;

  // Commits on the path in this clock
  assign delay_sent  = req_wr_r && req_kind_r == REQ_DELAY;
  assign offset_sent = req_wr_r && req_kind_r == REQ_OFFSET;
  assign ring_sent   = req_wr_r && req_kind_r == REQ_RING;

  // Collect staged byte masks. A start of frame drops them unless their commit
  // still waits, and each commit drops its own as it goes out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_delay_mask_r  <= '0;
      stage_offset_mask_r <= '0;
    end else begin
      if (delay_sent || (i_sof && !delay_wait_r)) begin
        stage_delay_mask_r <= '0;
      end
      if (delay_take && !i_sof) begin
        stage_delay_mask_r[i_lane[WORD_LSB-1:0]] <= 1'b1;
      end
      if (offset_sent || (i_sof && !offset_wait_r)) begin
        stage_offset_mask_r <= '0;
      end
      if (offset_take && !i_sof) begin
        stage_offset_mask_r[i_lane] <= 1'b1;
      end
    end
  end

  // Staged data, qualified by the masks
  always_ff @(posedge i_clk) begin
    if (delay_take) begin
      stage_delay_r[BYTE_W*i_lane[WORD_LSB-1:0]+:BYTE_W] <= i_wdata;
    end
    if (offset_take) begin
      stage_offset_r[BYTE_W*i_lane+:BYTE_W] <= i_wdata;
    end
  end

  // Stage RING and let its commit wait behind the others
  if (RING_EN) begin : g_ring
    logic [    WORD_W-1:0] stage_ring_r;
    logic [WORD_BYTES-1:0] stage_ring_mask_r;
    logic                  ring_wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_ring_mask_r <= '0;
        ring_wait_r       <= 1'b0;
      end else begin
        ring_wait_r <= ring_due && (byte_access || delay_due || offset_due);
        if (ring_sent || (i_sof && !ring_wait_r)) begin
          stage_ring_mask_r <= '0;
        end
        if (ring_take && !i_sof) begin
          stage_ring_mask_r[i_lane[WORD_LSB-1:0]] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (ring_take) begin
        stage_ring_r[BYTE_W*i_lane[WORD_LSB-1:0]+:BYTE_W] <= i_wdata;
      end
    end

    assign stage_ring      = stage_ring_r;
    assign stage_ring_mask = stage_ring_mask_r;
    assign ring_wait       = ring_wait_r;
  end else begin : g_no_ring
    logic unused_ring;
    assign unused_ring     = ring_take || ring_sent;
    assign stage_ring      = '0;
    assign stage_ring_mask = '0;
    assign ring_wait       = 1'b0;
  end

  // Shared-path accesses: reads and arm writes at their byte, commits after a good end.
  // A byte in the clock of the frame end takes the path first, and the commits
  // wait one clock each behind it, RING last. A mask that goes out in the clock
  // of a frame end belongs to the previous frame.
  assign byte_access = i_rd_group || i_wr_arm;
  assign delay_due   = (i_end_good && ((|stage_delay_mask_r && !delay_sent) || delay_take)) ||
                       delay_wait_r;
  assign offset_due  = (i_end_good && ((|stage_offset_mask_r && !offset_sent) || offset_take)) ||
                       offset_wait_r;
  assign ring_due    = (i_end_good && ((|stage_ring_mask && !ring_sent) || ring_take)) || ring_wait;

  always_comb begin
    req_rd_nxt   = 1'b0;
    req_wr_nxt   = 1'b0;
    req_kind_nxt = REQ_BYTE;
    req_addr_nxt = i_word_addr;
    if (byte_access) begin
      req_rd_nxt = i_rd_group;
      req_wr_nxt = i_wr_arm;
    end else if (delay_due) begin
      req_wr_nxt   = 1'b1;
      req_kind_nxt = REQ_DELAY;
      req_addr_nxt = REG_DELAY[ADDR_MSB:WORD_LSB];
    end else if (offset_due) begin
      req_wr_nxt   = 1'b1;
      req_kind_nxt = REQ_OFFSET;
      req_addr_nxt = REG_OFFSET_LO[ADDR_MSB:WORD_LSB];
    end else if (ring_due) begin
      req_wr_nxt   = 1'b1;
      req_kind_nxt = REQ_RING;
      req_addr_nxt = REG_RING[ADDR_MSB:WORD_LSB];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_rd_r      <= 1'b0;
      req_wr_r      <= 1'b0;
      req_kind_r    <= REQ_BYTE;
      delay_wait_r  <= 1'b0;
      offset_wait_r <= 1'b0;
      ahead_r       <= 1'b0;
    end else begin
      req_rd_r      <= req_rd_nxt;
      req_wr_r      <= req_wr_nxt;
      req_kind_r    <= req_kind_nxt;
      delay_wait_r  <= delay_due && byte_access;
      offset_wait_r <= offset_due && (byte_access || delay_due);
      ahead_r       <= commit_wait && (ahead_r || byte_access);
    end
  end

  // Request data, no reset needed because the strobes qualify it
  always_ff @(posedge i_clk) begin
    req_addr_r <= req_addr_nxt;
    req_byte_r <= i_wdata;
    req_lane_r <= i_lane;
  end

  // Commits send the staged group, a byte goes out on every lane with one strobe.
  // RING is the high word of its group.
  always_comb begin
    o_dg_req = '0;
    o_dg_req.rd = req_rd_r;
    o_dg_req.wr = req_wr_r;
    o_dg_req.dg = 1'b1;
    o_dg_req.addr = req_addr_r;
    case (req_kind_r)
      REQ_DELAY: begin
        o_dg_req.wdata = {WORD_W'(0), stage_delay_r};
        o_dg_req.wstrb = {WORD_BYTES'(0), stage_delay_mask_r};
      end
      REQ_OFFSET: begin
        o_dg_req.wdata = stage_offset_r;
        o_dg_req.wstrb = stage_offset_mask_r;
      end
      REQ_RING: begin
        o_dg_req.wdata = {stage_ring, WORD_W'(0)};
        o_dg_req.wstrb = {stage_ring_mask, WORD_BYTES'(0)};
      end
      default: begin
        o_dg_req.wdata = {NS_BYTES{req_byte_r}};
        o_dg_req.wstrb[req_lane_r] = req_wr_r;
      end
    endcase
  end

`ifndef SYNTHESIS
  // verilator coverage_off

  // Every commit writes bytes. A commit without a strobe means that its bytes were
  // dropped before it went out.
  a_commit_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_wr_r && req_kind_r != REQ_BYTE |-> o_dg_req.wstrb != '0);

  // Every commit of a good frame end reaches the path, behind at most one byte
  // and the commits before it, and nothing takes the path while a commit waits.
  // Left out where a test breaks the spacing on purpose, because the bytes of an
  // early frame take the path first.
`ifndef ODC_SPACING_ERRORS
  // Follow the open attempts of each ##[1:N] in a shift register: bit i-1 is
  // an attempt from i clocks before that no commit has met yet. A commit
  // meets every open attempt, and reset ends them as disable iff does.
  logic       sva_delay_start;
  logic       sva_offset_start;
  logic       sva_ring_start;
  logic       sva_delay_commit;
  logic       sva_offset_commit;
  logic       sva_ring_commit;
  logic [1:0] sva_delay_open_r;
  logic [2:0] sva_offset_open_r;
  logic [3:0] sva_ring_open_r;

  assign sva_delay_start   = i_end_good && (|stage_delay_mask_r || i_wr_delay);
  assign sva_offset_start  = i_end_good && (|stage_offset_mask_r || i_wr_offset);
  assign sva_ring_start    = i_end_good && (|stage_ring_mask || i_wr_ring);
  assign sva_delay_commit  = req_wr_r && req_kind_r == REQ_DELAY;
  assign sva_offset_commit = req_wr_r && req_kind_r == REQ_OFFSET;
  assign sva_ring_commit   = req_wr_r && req_kind_r == REQ_RING;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_delay_open_r  <= '0;
      sva_offset_open_r <= '0;
      sva_ring_open_r   <= '0;
    end else begin
      sva_delay_open_r  <= {sva_delay_open_r[0] & ~sva_delay_commit, sva_delay_start};
      sva_offset_open_r <= {sva_offset_open_r[1:0] & {2{~sva_offset_commit}}, sva_offset_start};
      sva_ring_open_r   <= {sva_ring_open_r[2:0] & {3{~sva_ring_commit}}, sva_ring_start};
    end
  end

  a_delay_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_delay_open_r[1] |-> sva_delay_commit);
  a_offset_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_offset_open_r[2] |-> sva_offset_commit);
  a_ring_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_ring_open_r[3] |-> sva_ring_commit);
  a_commit_wait_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    delay_wait_r || offset_wait_r || ring_wait |-> !byte_access);
`endif

  // The RING commit follows the others of its frame end
  a_ring_after_others :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_wr_r && req_kind_r == REQ_RING |-> !delay_wait_r && !offset_wait_r);

  // The engine drops an access that its caller still presents
  a_drop_no_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_access_drop |-> !i_rd_group && !i_wr_arm);

  // Wait of a commit, against a model of the specification's rules. The model
  // stages a frame's DELAY, OFFSET and RING bytes unless a commit of the last
  // frame end is still to compete, and gives each commit of a good frame end the
  // clock of the table, behind a byte of the frame end and the commits before
  // it. At most one access of a new frame may go ahead, so each commit must
  // compete no later than one clock after that.
  localparam int SVA_REGS = 3;
  localparam longint SVA_AHEAD = 1;

  longint                sva_clock_r;
  logic   [SVA_REGS-1:0] sva_staged_r;
  logic   [SVA_REGS-1:0] sva_pending_r;
  longint                sva_deadline_r[SVA_REGS];
  logic   [SVA_REGS-1:0] sva_byte;
  logic   [SVA_REGS-1:0] sva_competes;
  logic   [SVA_REGS-1:0] sva_left;
  logic   [SVA_REGS-1:0] sva_due;
  logic   [SVA_REGS-1:0] sva_overdue;
  logic                  sva_end_byte;

  assign sva_byte     = {i_wr_ring, i_wr_offset, i_wr_delay};
  assign sva_competes = {
    o_dg_req.wr && o_dg_req.addr == REG_RING[ADDR_MSB:WORD_LSB],
    o_dg_req.wr && o_dg_req.addr == REG_OFFSET_LO[ADDR_MSB:WORD_LSB],
    o_dg_req.wr && o_dg_req.addr == REG_DELAY[ADDR_MSB:WORD_LSB]
  };
  assign sva_left     = sva_pending_r & ~sva_competes;
  assign sva_due      = sva_left == '0 ? sva_staged_r | sva_byte : sva_staged_r;
  assign sva_end_byte = (i_rd_group || i_wr_arm) && sva_left == '0;

  always_comb begin
    for (int r = 0; r < SVA_REGS; r++) begin
      sva_overdue[r] = sva_left[r] && sva_clock_r >= sva_deadline_r[r];
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_clock_r   <= 0;
      sva_staged_r  <= '0;
      sva_pending_r <= '0;
    end else begin
      longint next_slot;

      sva_clock_r   <= sva_clock_r + 1;
      sva_pending_r <= sva_left;
      if (i_sof) begin
        sva_staged_r <= '0;
      end else if (i_end_good) begin
        sva_staged_r <= '0;
        next_slot = sva_clock_r + 1 + longint'(sva_end_byte);
        for (int r = 0; r < SVA_REGS; r++) begin
          if (sva_due[r]) begin
            sva_pending_r[r]  <= 1'b1;
            sva_deadline_r[r] <= next_slot + SVA_AHEAD;
            next_slot = next_slot + 1;
          end
        end
      end else if (sva_left == '0) begin
        sva_staged_r <= sva_staged_r | sva_byte;
      end
    end
  end

  // Every commit competes by its bound, and only a commit of the model does
  a_commit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_overdue == '0);
  a_commit_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sva_competes & ~sva_pending_r) == '0);

  // verilator coverage_on
`endif

endmodule
