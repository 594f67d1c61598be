// Otley-DC port receive latches

module odc_port_latch
  import odc_pkg::*;
#(
    parameter int          NUM_PORTS    = 4,
    parameter bit          LOOP_DIFF_EN = 1'b1,
    parameter logic [31:0] FWD_DEFAULT  = 32'h0000_0000
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic      [      MAX_PORTS-1:0]      i_sof_valid,
    input  logic      [      MAX_PORTS-1:0][3:0] i_sof_phase,
    input  systime_t                             i_time,
    input  logic                                 i_step,
    input  logic      [               31:0]      i_delay,
    input  logic      [               63:0]      i_offset,
    input  reg_req_t                             i_reg_req,
    output reg_rsp_t                             o_reg_rsp,
    output logic      [JOB_PORT3:JOB_FRAME]      o_seq_req,
    input  logic      [JOB_PORT3:JOB_FRAME]      i_seq_gnt,
    output seq_opnd_t [JOB_PORT3:JOB_FRAME]      o_seq_opnd,
    input  seq_res_t                             i_seq_res,
    output logic                                 o_irq_rx_done
);

  localparam int LAST_PORT = MAX_PORTS - 1;
  localparam int FRAME_JOB = int'(JOB_FRAME);
  localparam int PORT_JOB = int'(JOB_PORT1) - 1;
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
  localparam int ST_VALID = 8;
  localparam int ST_RANGE = 12;

  // Built ports and loop differences
  logic [LAST_PORT:1] port_en;
  logic [LAST_PORT:1] loop_en;
  always_comb begin
    for (int k = 1; k <= LAST_PORT; k++) begin
      port_en[k] = (k < NUM_PORTS);
      loop_en[k] = (k < NUM_PORTS) && LOOP_DIFF_EN;
    end
  end

  // Frame context of port 0
  logic                           frame_busy_r;
  logic                           frame_req_r;
  logic [   TS_W-1:0]             frame_ts_r;
  logic [        3:0]             frame_code_r;
  logic                           frame_done_r;
  logic                           frame_step_r;
  logic                           frame_bad_r;
  logic [ TS32_W-1:0]             t0_r;

  // Downstream port slots
  logic [LAST_PORT:1]             win_r;
  logic [LAST_PORT:1]             held_r;
  logic [LAST_PORT:1][TS32_W-1:0] raw_r;
  logic [LAST_PORT:1][       3:0] code_r;
  logic [LAST_PORT:1]             req_r;
  logic [LAST_PORT:1]             conv_r;

  // Measurement
  logic                           meas_r;
  logic                           meas_cur_r;
  logic                           host_pend_r;
  logic                           rx0_need_r;
  logic [LAST_PORT:1]             need_r;
  logic                           meas_inval_r;
  logic [ TS32_W-1:0]             meas_t0_r;

  // Visible registers
  logic [   TS_W-1:0]             rx0_r;
  logic [LAST_PORT:1][TS32_W-1:0] rx_r;
  logic [LAST_PORT:1][      31:0] loop_r;
  logic [LAST_PORT:1][      31:0] fwd_r;
  logic                           st_done_r;
  logic                           st_invalid_r;
  logic                           st_overrun_r;
  logic                           st_arm_lost_r;
  logic [LAST_PORT:0]             st_valid_r;
  logic [LAST_PORT:1]             st_range_r;
  logic                           irq_done_r;

  // Reads have no side effects in this unit
  logic                           unused_read;
  assign unused_read = i_reg_req.rd;

  // Register access decode
  logic [11:3] group;
  logic        wr_arm;
  logic        host_arm;
  logic        dg_arm;
  logic [31:0] status_clear;
  assign group    = i_reg_req.addr[11:3];
  assign wr_arm   = i_reg_req.wr && group == GROUP_ARM && |i_reg_req.wstrb[3:0];
  assign host_arm = wr_arm && !i_reg_req.dg;
  assign dg_arm   = wr_arm && i_reg_req.dg;
  always_comb begin
    status_clear = '0;
    if (i_reg_req.wr && group == GROUP_ARM) begin
      for (int b = 0; b < 4; b++) begin
        if (i_reg_req.wstrb[4+b]) status_clear[8*b+:8] = i_reg_req.wdata[32+8*b+:8];
      end
    end
  end

  // Sequencer results
  logic               res_frame;
  logic               res_frame_t0;
  logic               res_frame_local;
  logic [LAST_PORT:1] res_port;
  logic [LAST_PORT:1] res_loop;
  logic [LAST_PORT:1] res_local;
  logic [   TS_W-1:0] res_value;
  logic [       31:0] res_saturated;
  assign res_value = i_seq_res.value;
  assign res_frame = i_seq_res.valid && i_seq_res.job == JOB_FRAME;
  assign res_frame_t0 = res_frame && i_seq_res.sel == 2'd0;
  assign res_frame_local = res_frame && i_seq_res.last;
  always_comb begin
    for (int k = 1; k <= LAST_PORT; k++) begin
      res_port[k]  = port_en[k] && i_seq_res.valid && i_seq_res.job == job_e'(PORT_JOB + k);
      res_loop[k]  = res_port[k] && loop_en[k] && i_seq_res.sel == 2'd1;
      res_local[k] = res_port[k] && i_seq_res.last;
    end
  end

  // Saturate a signed difference to {ns[23:0], frac[7:0]}
  always_comb begin
    if (!i_seq_res.flag[0]) res_saturated = res_value[31:0];
    else if (res_value[TS_W-1]) res_saturated = 32'h8000_0000;
    else res_saturated = 32'h7FFF_FFFF;
  end

  // Port-0 start of frame
  logic frame_free;
  logic sof0_take;
  logic sof0_drop;
  assign frame_free = !frame_busy_r || res_frame_local;
  assign sof0_take  = i_sof_valid[0] && frame_free;
  assign sof0_drop  = i_sof_valid[0] && !frame_free;

  // Downstream captures
  logic [LAST_PORT:1] sof_k;
  logic [LAST_PORT:1] capture;
  logic [LAST_PORT:1] capture_drop;
  always_comb begin
    for (int k = 1; k <= LAST_PORT; k++) begin
      sof_k[k]        = port_en[k] && i_sof_valid[k] && win_r[k] && !sof0_take;
      capture[k]      = sof_k[k] && !req_r[k];
      capture_drop[k] = sof_k[k] && req_r[k];
    end
  end

  // Port-0 time as it stands this clock
  logic            local0_ready;
  logic [TS_W-1:0] local0_now;
  logic            bad0_now;
  assign local0_ready = frame_done_r || res_frame_local;
  assign local0_now   = frame_done_r ? frame_ts_r : res_value;
  assign bad0_now     = frame_done_r ? frame_bad_r : (frame_step_r || i_step);

  // Port conversion requests
  logic               t0_ok;
  logic [LAST_PORT:1] raise;
  assign t0_ok = !LOOP_DIFF_EN || !rx0_need_r;
  always_comb begin
    for (int k = 1; k <= LAST_PORT; k++) begin
      raise[k] = meas_r && need_r[k] && held_r[k] && t0_ok && !req_r[k] && !conv_r[k];
    end
  end

  // Work left after this clock for the running measurement
  logic busy_after;
  logic commit0_res;
  assign commit0_res = rx0_need_r && res_frame_local;
  always_comb begin
    busy_after = rx0_need_r && !commit0_res;
    for (int k = 1; k <= LAST_PORT; k++) begin
      busy_after |= req_r[k] || raise[k] || (conv_r[k] && !res_local[k]) ||
                    (need_r[k] && !sof0_take);
    end
    busy_after &= meas_r;
  end

  // Arm decisions
  logic meas_current;
  logic start_host;
  logic start_dg_sof;
  logic start_dg_now;
  logic start_at_sof;
  logic start_any;
  logic dg_lost;
  logic commit0_arm;
  logic done_now;
  assign meas_current = meas_cur_r && !sof0_take;
  assign start_host = sof0_take && host_pend_r && !busy_after;
  assign start_dg_sof = sof0_take && dg_arm && !busy_after;
  assign start_dg_now = dg_arm && !sof0_take && !meas_current && !busy_after &&
                        (local0_ready || frame_busy_r);
  assign dg_lost = dg_arm && !sof0_take && !meas_current && busy_after;
  assign start_at_sof = start_host || start_dg_sof;
  assign start_any = start_at_sof || start_dg_now;
  assign commit0_arm = start_dg_now && local0_ready;
  assign done_now = meas_r && !busy_after;

  // Steps that fall inside the measurement
  logic inval_now;
  always_comb begin
    inval_now = meas_inval_r || (i_step && (rx0_need_r || |req_r || |conv_r)) ||
                (commit0_res && (frame_step_r || i_step));
    for (int k = 1; k <= LAST_PORT; k++) begin
      if (raise[k] && (frame_step_r || i_step)) inval_now = 1'b1;
    end
  end

  // Frame slot and captures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_busy_r <= 1'b0;
      frame_req_r  <= 1'b0;
      frame_done_r <= 1'b0;
      frame_step_r <= 1'b0;
      frame_bad_r  <= 1'b0;
      win_r        <= '0;
      held_r       <= '0;
      req_r        <= '0;
      conv_r       <= '0;
    end else begin
      // Track steps since the frame opened
      frame_step_r <= frame_step_r || i_step;
      if (res_frame_local) begin
        frame_busy_r <= 1'b0;
        frame_done_r <= 1'b1;
        frame_bad_r  <= frame_step_r || i_step;
      end
      if (frame_req_r && i_seq_gnt[FRAME_JOB]) frame_req_r <= 1'b0;

      // Open a new frame context
      if (sof0_take) begin
        frame_busy_r <= 1'b1;
        frame_req_r  <= 1'b1;
        frame_done_r <= 1'b0;
        frame_step_r <= i_step;
        win_r        <= port_en;
        held_r       <= '0;
      end

      for (int k = 1; k <= LAST_PORT; k++) begin
        if (capture[k]) begin
          held_r[k] <= 1'b1;
          win_r[k]  <= 1'b0;
        end
        if (capture_drop[k]) win_r[k] <= 1'b0;
        if (raise[k]) begin
          req_r[k]  <= 1'b1;
          held_r[k] <= 1'b0;
        end
        if (req_r[k] && i_seq_gnt[PORT_JOB+k]) begin
          req_r[k]  <= 1'b0;
          conv_r[k] <= 1'b1;
        end
        if (res_local[k]) conv_r[k] <= 1'b0;
      end
    end
  end

  // Capture data, no reset needed because flags qualify it
  always_ff @(posedge i_clk) begin
    if (sof0_take) begin
      frame_ts_r   <= {i_time.ns, i_time.frac[FRAC_W-1-:TS_FRAC_W]};
      frame_code_r <= i_sof_phase[0];
    end else if (res_frame_local) begin
      frame_ts_r <= res_value;
    end
    if (res_frame_t0) t0_r <= res_value[TS32_W-1:0];
    for (int k = 1; k <= LAST_PORT; k++) begin
      if (capture[k]) begin
        raw_r[k]  <= {i_time.ns[31:0], i_time.frac[FRAC_W-1-:TS_FRAC_W]};
        code_r[k] <= i_sof_phase[k];
      end
    end
    if (commit0_res || commit0_arm) meas_t0_r <= t0_r;
  end

  // Measurement control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_r       <= 1'b0;
      meas_cur_r   <= 1'b0;
      host_pend_r  <= 1'b0;
      rx0_need_r   <= 1'b0;
      need_r       <= '0;
      meas_inval_r <= 1'b0;
      irq_done_r   <= 1'b0;
    end else begin
      if (done_now) meas_r <= 1'b0;
      if (start_any) meas_r <= 1'b1;
      irq_done_r <= done_now;

      // Host arm waits for a port-0 start of frame
      if (start_any) host_pend_r <= 1'b0;
      if (host_arm) host_pend_r <= 1'b1;

      // Close the windows of the measured frame
      if (sof0_take) begin
        meas_cur_r <= 1'b0;
        need_r     <= '0;
      end
      if (commit0_res) rx0_need_r <= 1'b0;
      for (int k = 1; k <= LAST_PORT; k++) begin
        if (raise[k]) need_r[k] <= 1'b0;
      end

      meas_inval_r <= inval_now;

      // Start a measurement
      if (start_any) begin
        meas_cur_r   <= 1'b1;
        need_r       <= port_en;
        rx0_need_r   <= !commit0_arm;
        meas_inval_r <= commit0_arm && bad0_now;
      end
    end
  end

  // Visible registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx0_r         <= '0;
      rx_r          <= '0;
      loop_r        <= '0;
      st_done_r     <= 1'b0;
      st_invalid_r  <= 1'b0;
      st_overrun_r  <= 1'b0;
      st_arm_lost_r <= 1'b0;
      st_valid_r    <= '0;
      st_range_r    <= '0;
      for (int k = 1; k <= LAST_PORT; k++) begin
        fwd_r[k] <= port_en[k] && LOOP_DIFF_EN ? FWD_DEFAULT : '0;
      end
    end else begin
      // Clear sticky bits written with one
      if (status_clear[ST_DONE]) st_done_r <= 1'b0;
      if (status_clear[ST_INVALID]) st_invalid_r <= 1'b0;
      if (status_clear[ST_OVERRUN]) st_overrun_r <= 1'b0;
      if (status_clear[ST_ARM_LOST]) st_arm_lost_r <= 1'b0;

      // Record errors
      if (sof0_drop || |capture_drop) st_overrun_r <= 1'b1;
      if (dg_lost) st_arm_lost_r <= 1'b1;

      // Report a finished measurement
      if (done_now) begin
        st_done_r <= 1'b1;
        if (inval_now) st_invalid_r <= 1'b1;
      end

      // Write converted times
      if (commit0_res || commit0_arm) begin
        rx0_r         <= local0_now;
        st_valid_r[0] <= 1'b1;
      end
      for (int k = 1; k <= LAST_PORT; k++) begin
        if (res_local[k]) begin
          rx_r[k]       <= res_value[TS32_W-1:0];
          st_valid_r[k] <= 1'b1;
        end
        if (res_loop[k]) begin
          loop_r[k]     <= res_saturated;
          st_range_r[k] <= i_seq_res.flag[0];
        end
      end

      // A new measurement clears its own results
      if (start_any) begin
        st_done_r    <= 1'b0;
        st_invalid_r <= 1'b0;
        st_range_r   <= '0;
        st_valid_r   <= {{LAST_PORT{1'b0}}, commit0_arm};
      end

      // Forwarding constants
      for (int k = 1; k <= LAST_PORT; k++) begin
        if (i_reg_req.wr && port_en[k] && LOOP_DIFF_EN) begin
          for (int b = 0; b < 4; b++) begin
            if (k == 1 && group == GROUP_FWD12 && i_reg_req.wstrb[b])
              fwd_r[k][8*b+:8] <= i_reg_req.wdata[8*b+:8];
            if (k == 2 && group == GROUP_FWD12 && i_reg_req.wstrb[4+b])
              fwd_r[k][8*b+:8] <= i_reg_req.wdata[32+8*b+:8];
            if (k == 3 && group == GROUP_FWD3 && i_reg_req.wstrb[b])
              fwd_r[k][8*b+:8] <= i_reg_req.wdata[8*b+:8];
          end
        end
      end
    end
  end

  // Sequencer requests and operands
  always_comb begin
    o_seq_req = '0;
    o_seq_opnd = '0;
    o_seq_req[FRAME_JOB] = frame_req_r;
    o_seq_opnd[FRAME_JOB].a = frame_ts_r;
    o_seq_opnd[FRAME_JOB].code = frame_code_r;
    o_seq_opnd[FRAME_JOB].b = {{(TS_W - 32) {1'b0}}, i_delay};
    o_seq_opnd[FRAME_JOB].c = {i_offset, {TS_FRAC_W{1'b0}}};
    for (int k = 1; k <= LAST_PORT; k++) begin
      // Tie off removed ports so their slots synthesize away
      if (port_en[k]) begin
        o_seq_req[PORT_JOB+k] = req_r[k];
        o_seq_opnd[PORT_JOB+k].a = {{(TS_W - TS32_W) {1'b0}}, raw_r[k]};
        o_seq_opnd[PORT_JOB+k].code = code_r[k];
        o_seq_opnd[PORT_JOB+k].d = {i_offset, {TS_FRAC_W{1'b0}}};
      end
      if (loop_en[k]) begin
        o_seq_opnd[PORT_JOB+k].b = {{(TS_W - TS32_W) {1'b0}}, meas_t0_r};
        o_seq_opnd[PORT_JOB+k].c = {{(TS_W - 32) {1'b0}}, fwd_r[k]};
        o_seq_opnd[PORT_JOB+k].mode = 2'b01;
      end
    end
  end

  // Register read data
  logic [31:0] arm_word;
  logic [31:0] status_word;
  logic [31:0] frac_word;
  always_comb begin
    arm_word = {30'b0, host_pend_r, meas_r};
    status_word = '0;
    status_word[ST_DONE] = st_done_r;
    status_word[ST_INVALID] = st_invalid_r;
    status_word[ST_OVERRUN] = st_overrun_r;
    status_word[ST_ARM_LOST] = st_arm_lost_r;
    status_word[ST_VALID+:MAX_PORTS] = st_valid_r;
    for (int k = 1; k <= LAST_PORT; k++) status_word[ST_RANGE+k] = st_range_r[k];
    frac_word = {rx_r[3][7:0], rx_r[2][7:0], rx_r[1][7:0], rx0_r[7:0]};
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
        o_reg_rsp.rdata = rx0_r[TS_W-1:TS_FRAC_W];
      end
      GROUP_RX12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {rx_r[2][TS32_W-1:TS_FRAC_W], rx_r[1][TS32_W-1:TS_FRAC_W]};
      end
      GROUP_RX3: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {frac_word, rx_r[3][TS32_W-1:TS_FRAC_W]};
      end
      GROUP_LOOP12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {loop_r[2], loop_r[1]};
      end
      GROUP_LOOP3: begin
        o_reg_rsp.hit   = !i_reg_req.addr[2];
        o_reg_rsp.rdata = {32'b0, loop_r[3]};
      end
      GROUP_FWD12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {fwd_r[2], fwd_r[1]};
      end
      GROUP_FWD3: begin
        o_reg_rsp.hit   = !i_reg_req.addr[2];
        o_reg_rsp.rdata = {32'b0, fwd_r[3]};
      end
      default: o_reg_rsp = '0;
    endcase
  end

  assign o_irq_rx_done = irq_done_r;

`ifndef SYNTHESIS
  // One job per source, held until its grant
  a_frame_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seq_req[FRAME_JOB] && !i_seq_gnt[FRAME_JOB] |=> o_seq_req[FRAME_JOB]);
  a_frame_opnd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seq_req[FRAME_JOB] && !i_seq_gnt[FRAME_JOB] |=> $stable(
      frame_ts_r
  ) && $stable(
      frame_code_r
  ));
  a_frame_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_seq_gnt[FRAME_JOB] |-> o_seq_req[FRAME_JOB] ##1 !o_seq_req[FRAME_JOB]);
  a_frame_no_req_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_req[FRAME_JOB] |-> frame_busy_r);

  // Port-0 starts of frame keep their spacing, unless a test breaks it on purpose
`ifndef ODC_SPACING_ERRORS
  a_sof0_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sof_valid[0] |=> !i_sof_valid[0] [* (2 * SEQ_BUDGET - 1)]);
`endif

  // Port slots are never granted twice
  for (genvar g = 1; g <= LAST_PORT; g++) begin : g_port_checks
    a_port_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r[g] && !i_seq_gnt[PORT_JOB+g] |=> req_r[g]);
    a_port_raw_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r[g] |=> $stable(
        raw_r[g]
    ) || !req_r[g]);
    a_port_one_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_r[g] && conv_r[g]));
    a_port_removed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !port_en[g] |-> !req_r[g] && !conv_r[g] && !held_r[g]);
  end

  // Completion pulses once per measurement
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_rx_done |=> !o_irq_rx_done);
`endif

endmodule
