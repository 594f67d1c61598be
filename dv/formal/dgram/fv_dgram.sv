// Datagram engine proof harness

module fv_dgram
  import odc_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_sof,
    input logic            i_sof_gbe,
    input logic            i_dg_valid,
    input logic     [11:0] i_dg_addr,
    input logic            i_dg_read,
    input logic            i_dg_write,
    input logic     [ 7:0] i_dg_wdata,
    input logic            i_dg_frame_end,
    input logic            i_dg_frame_ok,
    input logic            i_dg_frame_circ,
    input logic     [ 3:0] i_rev,
    input logic     [ 3:0] i_port_speed,
    input logic            i_stale_event,
    input logic            i_arm_start,
    input ctrl_t           i_ctrl,
    input logic            i_step,
    input logic            i_pair_dg,
    input reg_req_t        i_reg_req,
    input logic     [63:0] i_dg_rdata,
    input logic            i_seq_gnt,
    input seq_res_t        i_seq_res
);

  localparam int STAGES = DG_RD_LATENCY - 1;

  pair_arm_t pair_arm;
  logic      unused_pair_arm;

  assign unused_pair_arm = ^pair_arm;

  // Kinds of read byte as the specification sorts them
  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_TIME,
    KIND_PATH
  } kind_e;

  typedef struct packed {
    logic       valid;
    kind_e      kind;
    logic [2:0] lane;
  } slot_t;

  logic      [ 7:0] dg_rdata;
  logic             dg_rvalid;
  reg_rsp_t         reg_rsp;
  reg_req_t         dg_req;
  logic             seq_req;
  seq_opnd_t        seq_opnd;
  logic      [31:0] delay;
  logic      [63:0] offset;
  logic             tdiff_valid;
  logic      [31:0] tdiff;
  logic             irq_tdiff;
  logic             irq_err;

  logic             init_r = 1'b1;
  logic             open_r;
  logic             job_open_r;
  logic             has_time_r;
  logic             comp_known_r;
  ts_t              comp_r;
  slot_t            slot_in;
  slot_t            slot_r        [STAGES];
  logic             rvalid_r;
  logic      [ 7:0] expected_r;
  logic      [ 7:0] expected;
  logic             frame_last;
  logic             frame_comp;
  logic             sof_no_time;

  // Compare a pipeline stage of the engine with the harness's
  function automatic logic stage_matches(input logic [5:0] stage, input slot_t slot);
    logic [1:0] kind;
    kind = stage[4:3];
    if (stage[5] != slot.valid) return 1'b0;
    if (!slot.valid) return 1'b1;
    return stage[2:0] == slot.lane && kind == 2'(slot.kind);
  endfunction

  odc_dgram u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sof          (i_sof),
      .i_sof_gbe      (i_sof_gbe),
      .i_dg_valid     (i_dg_valid),
      .i_dg_addr      (i_dg_addr),
      .i_dg_read      (i_dg_read),
      .i_dg_write     (i_dg_write),
      .i_dg_wdata     (i_dg_wdata),
      .o_dg_rdata     (dg_rdata),
      .o_dg_rvalid    (dg_rvalid),
      .i_dg_frame_end (i_dg_frame_end),
      .i_dg_frame_ok  (i_dg_frame_ok),
      .i_dg_frame_circ(i_dg_frame_circ),
      .i_rev          (i_rev),
      .i_port_speed   (i_port_speed),
      .i_stale_event  (i_stale_event),
      .i_arm_start    (i_arm_start),
      .i_ctrl         (i_ctrl),
      .i_step         (i_step),
      .i_pair_dg      (i_pair_dg),
      .o_pair_arm     (pair_arm),
      .i_reg_req      (i_reg_req),
      .o_reg_rsp      (reg_rsp),
      .o_dg_req       (dg_req),
      .i_dg_rdata     (i_dg_rdata),
      .o_seq_req      (seq_req),
      .i_seq_gnt      (i_seq_gnt),
      .o_seq_opnd     (seq_opnd),
      .i_seq_res      (i_seq_res),
      .o_delay        (delay),
      .o_offset       (offset),
      .o_tdiff_valid  (tdiff_valid),
      .o_tdiff        (tdiff),
      .o_irq_tdiff    (irq_tdiff),
      .o_irq_err      (irq_err)
  );

  // Start in reset, everything else is free
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Port 0 has no orientation bit
  always_comb assume (!i_rev[0]);

  // Frame context from the specification
  assign frame_last  = i_seq_res.valid && i_seq_res.job == JOB_FRAME && i_seq_res.last;
  assign frame_comp  = i_seq_res.valid && i_seq_res.job == JOB_FRAME && i_seq_res.sel == 2'd1;
  assign sof_no_time = i_sof && job_open_r && !frame_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      job_open_r   <= 1'b0;
      has_time_r   <= 1'b1;
      comp_known_r <= 1'b0;
    end else begin
      if (frame_last) job_open_r <= 1'b0;
      if (frame_comp && has_time_r) begin
        comp_known_r <= 1'b1;
        comp_r       <= i_seq_res.value;
      end
      if (i_dg_frame_end && open_r) open_r <= 1'b0;
      if (i_sof) begin
        open_r       <= 1'b1;
        job_open_r   <= 1'b1;
        has_time_r   <= !sof_no_time;
        comp_known_r <= 1'b0;
      end
    end
  end

  // Sort each read strobe
  always_comb begin
    slot_in.valid = i_dg_valid && i_dg_read;
    slot_in.lane  = i_dg_addr[2:0];
    if (!open_r) slot_in.kind = KIND_NONE;
    else if (i_dg_addr[11:3] == REG_SYSTIME_LO[11:3]) slot_in.kind = KIND_TIME;
    // Take the engine's drop of a group read behind waiting commits as given
    else if (u_dut.rd_snap_new && u_dut.access_drop) slot_in.kind = KIND_NONE;
    else slot_in.kind = KIND_PATH;
  end

  // Byte due three clocks after the strobe, from the compensated time or the path
  always_comb begin
    case (slot_r[STAGES-1].kind)
      KIND_TIME: expected = comp_known_r ? comp_r[TS_FRAC_W+8*slot_r[STAGES-1].lane+:8] : 8'h00;
      KIND_PATH: expected = i_dg_rdata[8*slot_r[STAGES-1].lane+:8];
      default:   expected = 8'h00;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < STAGES; k++) slot_r[k] <= '0;
      rvalid_r   <= 1'b0;
      expected_r <= '0;
    end else begin
      slot_r[0] <= slot_in;
      for (int k = 1; k < STAGES; k++) slot_r[k] <= slot_r[k-1];
      rvalid_r   <= slot_r[STAGES-1].valid;
      expected_r <= slot_r[STAGES-1].valid ? expected : 8'h00;
    end
  end

  // Every read strobe returns its byte exactly DG_RD_LATENCY clocks later
  always_comb begin
    if (!init_r) assert (dg_rvalid == rvalid_r);
  end

`ifdef DATA
  // The sequencer keeps its protocol: a grant only to a request, and the time
  // difference at least two clocks after its grant, once
  logic       granted_r;
  logic [2:0] grant_age_r;
  logic       clobbered_r;
  logic       tdiff_result;

  assign tdiff_result = i_seq_res.valid && i_seq_res.job == JOB_TDIFF;

  always_comb begin
    if (i_seq_gnt) assume (seq_req);
    if (tdiff_result) assume (granted_r && grant_age_r >= 3'd2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r   <= 1'b0;
      grant_age_r <= '0;
    end else begin
      if (grant_age_r != '1) grant_age_r <= grant_age_r + 3'd1;
      if (tdiff_result) granted_r <= 1'b0;
      if (i_seq_gnt) begin
        granted_r   <= 1'b1;
        grant_age_r <= 3'd1;
      end
    end
  end

  // Note when a held difference has overwritten the low word of the time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (frame_comp && has_time_r)) clobbered_r <= 1'b0;
    else if (u_dut.tdiff_keep) clobbered_r <= 1'b1;
  end

  // Speed of the last port-0 start of frame, which opened the frame, and the
  // speeds recorded by the last DELAY write, of the reversed ports too
  logic       last_speed_r;
  logic       record_r;
  logic [3:1] record_ports_r;
  logic       record_valid_r;
  logic [7:0] ref_mask_r;
  logic [7:0] ref_mask;
  logic       delay_write;
  logic       speed_drop;
  logic       speed_drop_r;
  logic       seq_req_r;
  logic       status_speed_r;
  logic       circ_drop;
  logic       circ_drop_r;
  logic       status_circ_r;

  assign delay_write = i_reg_req.wr && i_reg_req.addr[11:3] == REG_DELAY[11:3] &&
                       |i_reg_req.wstrb[3:0];
  assign ref_mask = ref_mask_r | (i_dg_valid && i_dg_write && open_r &&
                                  i_dg_addr[11:3] == REG_SYSTIME_LO[11:3] ?
                                  8'h01 << i_dg_addr[2:0] : 8'h00);
  assign speed_drop = i_dg_frame_end && i_dg_frame_ok && open_r && !i_sof &&
                      (ref_mask == 8'h0F || ref_mask == 8'hFF) && record_valid_r &&
                      (record_r != last_speed_r ||
                       |(i_rev[3:1] & (i_port_speed[3:1] ^ record_ports_r)));

  // A whole reference write whose circulating mark disagrees with the orientation
  assign circ_drop = i_dg_frame_end && i_dg_frame_ok && open_r && !i_sof &&
                     (ref_mask == 8'h0F || ref_mask == 8'hFF) && i_dg_frame_circ != |i_rev;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_speed_r   <= 1'b0;
      record_r       <= 1'b0;
      record_ports_r <= '0;
      record_valid_r <= 1'b0;
      ref_mask_r     <= '0;
      speed_drop_r   <= 1'b0;
      circ_drop_r    <= 1'b0;
    end else begin
      speed_drop_r <= speed_drop;
      circ_drop_r  <= circ_drop;
      ref_mask_r   <= i_sof ? 8'h00 : ref_mask;
      if (i_sof) last_speed_r <= i_sof_gbe;
      if (delay_write) begin
        record_r       <= last_speed_r;
        record_ports_r <= i_port_speed[3:1];
        record_valid_r <= 1'b1;
      end
    end
    seq_req_r      <= seq_req;
    status_speed_r <= u_dut.status_r[8];
    status_circ_r  <= u_dut.status_r[9];
  end

  // A speed drop sets SPEED, raises the error interrupt and requests no job, and
  // SPEED is set by nothing else
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (u_dut.g_speed.sof_speed_r == last_speed_r);
      assert (u_dut.g_speed.delay_speed_r == record_r);
      assert (u_dut.g_speed.delay_speed_valid_r == record_valid_r);
      assert (u_dut.g_ring.u_ring.g_speed.record_r == record_ports_r);
      assert (u_dut.g_ring.u_ring.written_r == record_valid_r);
      assert (u_dut.ref_mask_r == ref_mask_r);
      if (speed_drop_r) begin
        assert (irq_err);
        assert (!seq_req || seq_req_r);
        if (i_reg_req.addr[11:3] == REG_DG_STATUS[11:3]) assert (reg_rsp.rdata[8]);
      end
      if (u_dut.status_r[8] && !status_speed_r) assert (speed_drop_r);

      // The same for a circulating mark against the orientation and CIRC
      if (circ_drop_r) begin
        assert (irq_err);
        assert (!seq_req || seq_req_r);
        if (i_reg_req.addr[11:3] == REG_DG_STATUS[11:3]) assert (reg_rsp.rdata[9]);
      end
      if (u_dut.status_r[9] && !status_circ_r) assert (circ_drop_r);
    end
  end

  // Each byte equals the compensated time, the path's group or zero
  always_comb begin
    if (!init_r && dg_rvalid) assert (dg_rdata == expected_r);
  end

  // Tie the held difference to the frame end, so that induction closes
  always_comb begin
    if (!init_r && i_rst_n) begin
      if (comp_known_r) assert (u_dut.comp_r[TS_W-1:32] == comp_r[TS_W-1:32]);
      if (comp_known_r && !clobbered_r) assert (u_dut.comp_r == comp_r);
      if (comp_known_r && clobbered_r) assert (!open_r && u_dut.since_end_r >= 6'd4);
      if (u_dut.tdiff_req_r) assert (!granted_r);
      if (granted_r) assert (u_dut.tdiff_run_r);
      if (u_dut.tdiff_wait_r && granted_r) begin
        assert (u_dut.since_end_r >= 6'(grant_age_r) + 6'd1);
      end
      if (u_dut.tdiff_wait_r && u_dut.tdiff_req_r) assert (u_dut.since_end_r >= 6'd1);
      for (int k = 0; k < STAGES; k++) begin
        if (slot_r[k].valid && slot_r[k].kind == KIND_TIME) begin
          assert (open_r || u_dut.since_end_r <= 6'(k + 1));
        end
      end
    end
  end
`endif

  // Tie the engine's state to the specification's, so that induction closes
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (u_dut.frame_open_r == open_r);
      assert (u_dut.frame_job_r == job_open_r);
      assert (u_dut.comp_valid_r == comp_known_r);
      assert (u_dut.no_time_r == !has_time_r);
      assert (stage_matches(u_dut.stage1_r, slot_r[0]));
      assert (stage_matches(u_dut.stage2_r, slot_r[1]));
      assert (stage_matches(u_dut.stage3_r, slot_r[2]));
      assert (u_dut.rvalid_r == rvalid_r);

      // A difference waits at most until its delivery clock, and a frame that
      // opens meanwhile has no compensated time before that clock
      if (u_dut.tdiff_wait_r) begin
        assert (u_dut.since_end_r >= 6'd1 && u_dut.since_end_r <= 6'(SEQ_BUDGET + 1));
        if (open_r) assert (u_dut.since_end_r == 6'(SEQ_BUDGET + 1) && !comp_known_r);
      end
    end
  end

  // Reach a time byte from a known compensated time and one from the path
  always_comb begin
    if (!init_r) begin
      cover (dg_rvalid && rvalid_r && expected_r != 8'h00 && u_dut.comp_valid_r);
      cover (dg_rvalid && slot_r[STAGES-1].kind == KIND_PATH);
`ifdef DATA
      cover (speed_drop_r && !i_step);
      cover (circ_drop_r && speed_drop_r);
`endif
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{reg_rsp, dg_req, seq_req, seq_opnd, delay, offset, tdiff_valid, tdiff,
                            irq_tdiff, irq_err};

endmodule
