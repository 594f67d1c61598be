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
  localparam bit LOOP_BUILT = LOOP_DIFF_EN && NUM_PORTS > 1;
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

  // Frame context of port 0
  logic                           frame_busy_r;
  logic                           frame_req_r;
  logic [   TS_W-1:0]             frame_ts_r;
  logic [        3:0]             frame_code_r;
  logic                           frame_done_r;
  logic                           frame_step_r;
  logic                           frame_bad_r;

  // Measurement
  logic                           meas_r;
  logic                           meas_cur_r;
  logic                           host_pend_r;
  logic                           rx0_need_r;
  logic                           meas_inval_r;

  // Port 0 result and status
  logic [   TS_W-1:0]             rx0_r;
  logic                           st_done_r;
  logic                           st_invalid_r;
  logic                           st_overrun_r;
  logic                           st_arm_lost_r;
  logic                           st_valid0_r;
  logic                           irq_done_r;

  // Downstream ports as seen by the shared logic, zero where a port is not built
  logic [LAST_PORT:1]             port_req;
  logic [LAST_PORT:1]             port_conv;
  logic [LAST_PORT:1]             port_need;
  logic [LAST_PORT:1]             port_drop;
  logic [LAST_PORT:1]             port_raise;
  logic [LAST_PORT:1]             port_local;
  logic [LAST_PORT:1]             port_valid;
  logic [LAST_PORT:1]             port_range;
  logic [LAST_PORT:1][TS32_W-1:0] port_rx;
  logic [LAST_PORT:1][      31:0] port_loop;
  logic [LAST_PORT:1][      31:0] port_fwd;

  // Reads have no side effects in this unit
  logic                           unused_read;
  assign unused_read = i_reg_req.rd;

  // Decode register accesses
  logic [11:3] group;
  logic        wr_arm;
  logic        host_arm;
  logic        dg_arm;
  logic [31:0] status_clear;
  assign group    = i_reg_req.addr[11:3];
  assign wr_arm   = i_reg_req.wr && group == GROUP_ARM && |i_reg_req.wstrb[3:0];
  assign host_arm = wr_arm && !i_reg_req.dg;
  assign dg_arm   = wr_arm && i_reg_req.dg;

  // Unwritten bytes of wdata are zero on the register path
  assign status_clear = (i_reg_req.wr && group == GROUP_ARM) ? i_reg_req.wdata[63:32] : '0;

  // Decode sequencer results
  logic            res_frame;
  logic            res_frame_t0;
  logic            res_frame_local;
  logic [TS_W-1:0] res_value;
  assign res_value = i_seq_res.value;
  assign res_frame = i_seq_res.valid && i_seq_res.job == JOB_FRAME;
  assign res_frame_t0 = res_frame && i_seq_res.sel == 2'd0;
  assign res_frame_local = res_frame && i_seq_res.last;

  // Take or drop a port-0 start of frame
  logic frame_free;
  logic sof0_take;
  logic sof0_drop;
  assign frame_free = !frame_busy_r || res_frame_local;
  assign sof0_take  = i_sof_valid[0] && frame_free;
  assign sof0_drop  = i_sof_valid[0] && !frame_free;

  // Select the port-0 time as it stands this clock
  logic            local0_ready;
  logic [TS_W-1:0] local0_now;
  logic            bad0_now;
  assign local0_ready = frame_done_r || res_frame_local;
  assign local0_now   = frame_done_r ? frame_ts_r : res_value;
  assign bad0_now     = frame_done_r ? frame_bad_r : (frame_step_r || i_step);

  // Let ports convert once t0 is known
  logic t0_ok;
  assign t0_ok = !LOOP_BUILT || !rx0_need_r;

  // Find the work left after this clock
  logic busy_after;
  logic commit0_res;
  assign commit0_res = rx0_need_r && res_frame_local;
  assign busy_after = meas_r && ((rx0_need_r && !commit0_res) || |port_req || |port_raise ||
                                 |(port_conv & ~port_local) || (|port_need && !sof0_take));

  // Decide on arms
  logic meas_current;
  logic start_host;
  logic start_dg_sof;
  logic start_dg_now;
  logic start_at_sof;
  logic start_any;
  logic dg_lost;
  logic commit0_arm;
  logic commit0;
  logic done_now;
  assign meas_current = meas_cur_r && !sof0_take;
  assign start_host = sof0_take && host_pend_r && !busy_after;
  assign start_dg_sof = sof0_take && dg_arm && !busy_after;
  assign start_dg_now = dg_arm && !sof0_take && !meas_current && !busy_after &&
                        (local0_ready || frame_busy_r);
  assign dg_lost = dg_arm && !meas_current && busy_after;
  assign start_at_sof = start_host || start_dg_sof;
  assign start_any = start_at_sof || start_dg_now;
  assign commit0_arm = start_dg_now && local0_ready;
  assign commit0 = commit0_res || commit0_arm;
  assign done_now = meas_r && !busy_after;

  // Flag steps that fall inside the measurement
  logic step_now;
  logic inval_now;
  assign step_now = frame_step_r || i_step;
  assign inval_now = meas_inval_r || (i_step && (rx0_need_r || |port_req || |port_conv)) ||
                     (commit0_res && step_now) || (|port_raise && step_now);

  // Frame slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_busy_r <= 1'b0;
      frame_req_r  <= 1'b0;
      frame_done_r <= 1'b0;
      frame_step_r <= 1'b0;
      frame_bad_r  <= 1'b0;
    end else begin
      frame_step_r <= step_now;
      if (res_frame_local) begin
        frame_busy_r <= 1'b0;
        frame_done_r <= 1'b1;
        frame_bad_r  <= step_now;
      end
      if (frame_req_r && i_seq_gnt[FRAME_JOB]) frame_req_r <= 1'b0;

      // Open a new frame context
      if (sof0_take) begin
        frame_busy_r <= 1'b1;
        frame_req_r  <= 1'b1;
        frame_done_r <= 1'b0;
        frame_step_r <= i_step;
      end
    end
  end

  // Hold the raw capture until the grant, then the local time. Flags qualify
  // the data, so it needs no reset.
  always_ff @(posedge i_clk) begin
    if (sof0_take) begin
      frame_ts_r   <= {i_time.ns, i_time.frac[FRAC_W-1-:TS_FRAC_W]};
      frame_code_r <= i_sof_phase[0];
    end else if (res_frame_local) begin
      frame_ts_r <= res_value;
    end
  end

  // Measurement control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_r       <= 1'b0;
      meas_cur_r   <= 1'b0;
      host_pend_r  <= 1'b0;
      rx0_need_r   <= 1'b0;
      meas_inval_r <= 1'b0;
      irq_done_r   <= 1'b0;
    end else begin
      if (done_now) meas_r <= 1'b0;
      if (start_any) meas_r <= 1'b1;
      irq_done_r <= done_now;

      // Host arm waits for a port-0 start of frame
      if (start_any) host_pend_r <= 1'b0;
      if (host_arm) host_pend_r <= 1'b1;

      if (sof0_take) meas_cur_r <= 1'b0;
      if (commit0_res) rx0_need_r <= 1'b0;
      meas_inval_r <= inval_now;

      // Start a measurement
      if (start_any) begin
        meas_cur_r   <= 1'b1;
        rx0_need_r   <= !commit0_arm;
        meas_inval_r <= commit0_arm && bad0_now;
      end
    end
  end

  // Port 0 result and status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx0_r         <= '0;
      st_done_r     <= 1'b0;
      st_invalid_r  <= 1'b0;
      st_overrun_r  <= 1'b0;
      st_arm_lost_r <= 1'b0;
      st_valid0_r   <= 1'b0;
    end else begin
      // Clear sticky bits written with one
      if (status_clear[ST_DONE]) st_done_r <= 1'b0;
      if (status_clear[ST_INVALID]) st_invalid_r <= 1'b0;
      if (status_clear[ST_OVERRUN]) st_overrun_r <= 1'b0;
      if (status_clear[ST_ARM_LOST]) st_arm_lost_r <= 1'b0;

      // Record errors
      if (sof0_drop || |port_drop) st_overrun_r <= 1'b1;
      if (dg_lost) st_arm_lost_r <= 1'b1;

      // Report a finished measurement
      if (done_now) begin
        st_done_r <= 1'b1;
        if (inval_now) st_invalid_r <= 1'b1;
      end

      if (commit0) begin
        rx0_r       <= local0_now;
        st_valid0_r <= 1'b1;
      end

      // A new measurement clears its own results
      if (start_any) begin
        st_done_r    <= 1'b0;
        st_invalid_r <= 1'b0;
        st_valid0_r  <= commit0_arm;
      end
    end
  end

  // Keep t0 of the current frame and of the measured frame for loop differences
  logic [TS32_W-1:0] meas_t0;
  if (LOOP_BUILT) begin : g_t0
    logic [TS32_W-1:0] t0_r;
    logic [TS32_W-1:0] meas_t0_r;
    always_ff @(posedge i_clk) begin
      if (res_frame_t0) t0_r <= res_value[TS32_W-1:0];
      if (commit0) meas_t0_r <= t0_r;
    end
    assign meas_t0 = meas_t0_r;
  end else begin : g_no_t0
    logic unused_t0;
    assign unused_t0 = ^{res_frame_t0, t0_ok, meas_t0, i_seq_res.flag};
    assign meas_t0   = '0;
  end

  // Downstream ports
  for (genvar k = 1; k <= LAST_PORT; k++) begin : g_port
    if (k < NUM_PORTS) begin : g_built
      logic              win_r;
      logic              held_r;
      logic              req_r;
      logic              conv_r;
      logic              need_r;
      logic              valid_r;
      logic [TS32_W-1:0] raw_r;
      logic [       3:0] code_r;
      logic [TS32_W-1:0] rx_r;

      // Decode this port's events and results
      logic              sof;
      logic              capture;
      logic              raise;
      logic              res_port;
      logic              res_local;
      assign sof = i_sof_valid[k] && win_r && !sof0_take;
      assign capture = sof && !req_r;

      // A port-0 start of frame in the clock of the port-0 result closes the slot, so a
      // held capture raises its job in that clock instead of waiting one more for t0.
      assign raise = meas_r && need_r && held_r && (t0_ok || (sof0_take && commit0_res)) &&
                     !req_r && !conv_r;
      assign res_port = i_seq_res.valid && i_seq_res.job == job_e'(PORT_JOB + k);
      assign res_local = res_port && i_seq_res.last;

      // Slot and conversion state
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          win_r  <= 1'b0;
          held_r <= 1'b0;
          req_r  <= 1'b0;
          conv_r <= 1'b0;
        end else begin
          if (sof0_take) begin
            win_r  <= 1'b1;
            held_r <= 1'b0;
          end
          if (sof) win_r <= 1'b0;
          if (capture) held_r <= 1'b1;
          if (raise) begin
            req_r  <= 1'b1;
            held_r <= 1'b0;
          end
          if (req_r && i_seq_gnt[PORT_JOB+k]) begin
            req_r  <= 1'b0;
            conv_r <= 1'b1;
          end
          if (res_local) conv_r <= 1'b0;
        end
      end

      // Capture data, qualified by held_r and req_r
      always_ff @(posedge i_clk) begin
        if (capture) begin
          raw_r  <= {i_time.ns[31:0], i_time.frac[FRAC_W-1-:TS_FRAC_W]};
          code_r <= i_sof_phase[k];
        end
      end

      // Measurement of this port
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          need_r  <= 1'b0;
          valid_r <= 1'b0;
          rx_r    <= '0;
        end else begin
          if (sof0_take || raise) need_r <= 1'b0;
          if (res_local) begin
            rx_r    <= res_value[TS32_W-1:0];
            valid_r <= 1'b1;
          end
          if (start_any) begin
            need_r  <= 1'b1;
            valid_r <= 1'b0;
          end
        end
      end

      // Loop difference and forwarding constant
      if (LOOP_DIFF_EN) begin : g_loop
        logic [31:0] loop_r;
        logic [31:0] fwd_r;
        logic        range_r;
        logic        res_loop;
        logic [ 3:0] fwd_strobe;
        logic [31:0] fwd_data;
        assign res_loop = res_port && i_seq_res.sel == 2'd1;

        // FWD1 and FWD3 are low words of their groups, FWD2 the high word
        if (k == 2) begin : g_high
          assign fwd_strobe = (i_reg_req.wr && group == GROUP_FWD12) ? i_reg_req.wstrb[7:4] : '0;
          assign fwd_data   = i_reg_req.wdata[63:32];
        end else begin : g_low
          assign fwd_strobe = (i_reg_req.wr && group == (k == 1 ? GROUP_FWD12 : GROUP_FWD3)) ?
                              i_reg_req.wstrb[3:0] : '0;
          assign fwd_data = i_reg_req.wdata[31:0];
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            loop_r  <= '0;
            range_r <= 1'b0;
            fwd_r   <= FWD_DEFAULT;
          end else begin
            // Saturate the signed difference to {ns[23:0], frac[7:0]}
            if (res_loop) begin
              if (!i_seq_res.flag[0]) loop_r <= res_value[31:0];
              else if (res_value[TS_W-1]) loop_r <= 32'h8000_0000;
              else loop_r <= 32'h7FFF_FFFF;
              range_r <= i_seq_res.flag[0];
            end
            if (start_any) range_r <= 1'b0;
            for (int b = 0; b < 4; b++) begin
              if (fwd_strobe[b]) fwd_r[8*b+:8] <= fwd_data[8*b+:8];
            end
          end
        end

        assign port_loop[k]  = loop_r;
        assign port_fwd[k]   = fwd_r;
        assign port_range[k] = range_r;
      end else begin : g_no_loop
        assign port_loop[k]  = '0;
        assign port_fwd[k]   = '0;
        assign port_range[k] = 1'b0;
      end

      // Request and operands
      seq_opnd_t opnd;
      always_comb begin
        opnd = '0;
        opnd.a = {{(TS_W - TS32_W) {1'b0}}, raw_r};
        opnd.code = code_r;
        opnd.d = {i_offset, {TS_FRAC_W{1'b0}}};
        if (LOOP_DIFF_EN) begin
          opnd.b = {{(TS_W - TS32_W) {1'b0}}, meas_t0};
          opnd.c = {{(TS_W - 32) {1'b0}}, port_fwd[k]};
          opnd.mode = 2'b01;
        end
      end
      assign o_seq_req[PORT_JOB+k]  = req_r;
      assign o_seq_opnd[PORT_JOB+k] = opnd;

      assign port_req[k]   = req_r;
      assign port_conv[k]  = conv_r;
      assign port_need[k]  = need_r;
      assign port_drop[k]  = sof && req_r;
      assign port_raise[k] = raise;
      assign port_local[k] = res_local;
      assign port_valid[k] = valid_r;
      assign port_rx[k]    = rx_r;

`ifndef SYNTHESIS
      // One job at a time, raw time held until the grant
      a_port_req_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_r && !i_seq_gnt[PORT_JOB+k] |=> req_r);
      a_port_raw_stable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r |=> $stable(
          raw_r
      ) || !req_r);
      a_port_one_job :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_r && conv_r));
`endif
    end else begin : g_absent
      logic unused_port;
      assign unused_port = ^{i_sof_valid[k], i_sof_phase[k], i_seq_gnt[PORT_JOB+k]};
      assign o_seq_req[PORT_JOB+k]  = 1'b0;
      assign o_seq_opnd[PORT_JOB+k] = '0;
      assign port_req[k]            = 1'b0;
      assign port_conv[k]           = 1'b0;
      assign port_need[k]           = 1'b0;
      assign port_drop[k]           = 1'b0;
      assign port_raise[k]          = 1'b0;
      assign port_local[k]          = 1'b0;
      assign port_valid[k]          = 1'b0;
      assign port_range[k]          = 1'b0;
      assign port_rx[k]             = '0;
      assign port_loop[k]           = '0;
      assign port_fwd[k]            = '0;
    end
  end

  // Frame job request and operands
  seq_opnd_t frame_opnd;
  always_comb begin
    frame_opnd = '0;
    frame_opnd.a = frame_ts_r;
    frame_opnd.code = frame_code_r;
    frame_opnd.b = {{(TS_W - 32) {1'b0}}, i_delay};
    frame_opnd.c = {i_offset, {TS_FRAC_W{1'b0}}};
  end
  assign o_seq_req[FRAME_JOB]  = frame_req_r;
  assign o_seq_opnd[FRAME_JOB] = frame_opnd;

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
    status_word[ST_VALID+:MAX_PORTS] = {port_valid, st_valid0_r};
    status_word[ST_RANGE+1+:LAST_PORT] = port_range;
    frac_word = {port_rx[3][7:0], port_rx[2][7:0], port_rx[1][7:0], rx0_r[7:0]};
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
        o_reg_rsp.rdata = {port_rx[2][TS32_W-1:TS_FRAC_W], port_rx[1][TS32_W-1:TS_FRAC_W]};
      end
      GROUP_RX3: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {frac_word, port_rx[3][TS32_W-1:TS_FRAC_W]};
      end
      GROUP_LOOP12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {port_loop[2], port_loop[1]};
      end
      GROUP_LOOP3: begin
        o_reg_rsp.hit   = !i_reg_req.addr[2];
        o_reg_rsp.rdata = {32'b0, port_loop[3]};
      end
      GROUP_FWD12: begin
        o_reg_rsp.hit   = 1'b1;
        o_reg_rsp.rdata = {port_fwd[2], port_fwd[1]};
      end
      GROUP_FWD3: begin
        o_reg_rsp.hit   = !i_reg_req.addr[2];
        o_reg_rsp.rdata = {32'b0, port_fwd[3]};
      end
      default: o_reg_rsp = '0;
    endcase
  end

  assign o_irq_rx_done = irq_done_r;

`ifndef SYNTHESIS
  // One frame job at a time, operands held until the grant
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

  // Port-0 starts of frame keep the byte-interface spacing. Tests that break it
  // on purpose switch this one assertion off.
  a_sof0_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sof_valid[0] |=> !i_sof_valid[0] [* (2 * SEQ_BUDGET - 1)]);

  // Port jobs read t0 after their grant, so it holds while one is open
  if (LOOP_BUILT) begin : g_t0_checks
    a_meas_t0_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |port_req || |(port_conv & ~port_local) |=> $stable(meas_t0));
  end

  // Completion pulses once per measurement
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_rx_done |=> !o_irq_rx_done);
`endif

endmodule
