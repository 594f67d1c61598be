// Otley-DC downstream port slot

module odc_port_slot
  import odc_pkg::*;
  import odc_seq_pkg::*;
#(
    parameter job_e        JOB          = JOB_PORT1,
    parameter bit          LOOP_DIFF_EN = 1'b1,
    parameter bit          GBE_EN       = 1'b1,
    parameter bit          RING_EN      = 1'b1,
    parameter logic [31:0] FWD_DEFAULT  = 32'h0000_0000,
    parameter logic [31:0] RFWD_DEFAULT = 32'h0000_0000,

    localparam int WORD_W = 32,
    localparam int STRB_W = WORD_W / 8,
    localparam int TAG_W  = 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_sof_valid,
    input  logic                       i_sof_gbe,
    input  logic      [SOF_CODE_W-1:0] i_sof_phase,
    input  systime_t                   i_time,
    input  logic                       i_step,
    input  logic                       i_sof0_take,
    input  logic                       i_rev,
    input  logic                       i_commit0_res,
    input  logic                       i_meas,
    input  logic                       i_start,
    input  logic                       i_t0_ok,
    input  logic      [    TS32_W-1:0] i_meas_t0,
    input  logic                       i_meas_speed0,
    input  logic      [          63:0] i_offset,
    input  logic      [    STRB_W-1:0] i_fwd_strobe,
    input  logic      [    WORD_W-1:0] i_fwd_data,
    input  logic                       i_tag_write,
    input  logic      [     TAG_W-1:0] i_tag_data,
    input  logic      [    STRB_W-1:0] i_rfwd_strobe,
    input  logic      [    WORD_W-1:0] i_rfwd_data,
    input  logic                       i_rtag_write,
    input  logic      [     TAG_W-1:0] i_rtag_data,
    input  logic                       i_mismatch_clear,
    output logic                       o_seq_req,
    input  logic                       i_seq_gnt,
    output seq_opnd_t                  o_seq_opnd,
    input  seq_res_t                   i_seq_res,
    output logic                       o_req,
    output logic                       o_conv,
    output logic                       o_need,
    output logic                       o_drop,
    output logic                       o_raise,
    output logic                       o_local,
    output logic                       o_valid,
    output logic                       o_range,
    output logic      [    TS32_W-1:0] o_rx,
    output logic      [    WORD_W-1:0] o_loop,
    output logic      [    WORD_W-1:0] o_fwd,
    output logic                       o_speed,
    output logic      [     TAG_W-1:0] o_tag,
    output logic                       o_mismatch,
    output logic      [    WORD_W-1:0] o_rfwd,
    output logic      [     TAG_W-1:0] o_rtag,
    output logic                       o_rev_status,
    output logic                       o_rev_take,
    output logic                       o_conv_rev,
    output logic                       o_early_step
);

  // Code bits kept with a capture, bit 4 only for gigabit events
  localparam int KEEP_CODE_W = GBE_EN ? SOF_CODE_W : CODE_W;

  logic                   win_r;
  logic                   held_r;
  logic                   req_r;
  logic                   conv_r;
  logic                   need_r;
  logic                   valid_r;
  logic [     TS32_W-1:0] raw_r;
  logic [KEEP_CODE_W-1:0] code_r;
  logic [     TS32_W-1:0] rx_r;

  // Speed bits, constant zero without gigabit ports
  logic                   gbe;
  logic                   captured_gbe;

  // Reversed captures, constant zero without the ring
  logic                   rev_take;
  logic                   rev_drop;
  logic [     TS32_W-1:0] last_raw;
  logic [KEEP_CODE_W-1:0] last_code;
  logic                   last_gbe;
  logic                   job_rev;

  // Decode this port's events and results
  logic                   sof;
  logic                   capture;
  logic                   raise;
  logic                   grant;
  logic                   res_port;
  logic                   res_local;
  logic [     TS32_W-1:0] time_now;
  assign gbe = GBE_EN && i_sof_gbe;
  assign time_now = {i_time.ns[31:0], i_time.frac[FRAC_W-1-:TS_FRAC_W]};
  assign sof = i_sof_valid && win_r && !i_sof0_take;
  assign capture = sof && !req_r;

  // A port-0 start of frame in the clock of the port-0 result closes the slot, so a
  // held capture raises its job in that clock instead of waiting one more for t0.
  assign raise = i_meas && need_r && held_r && (i_t0_ok || (i_sof0_take && i_commit0_res)) &&
                 !req_r && !conv_r;
  assign grant = req_r && i_seq_gnt;
  assign res_port = i_seq_res.valid && i_seq_res.job == JOB;
  assign res_local = res_port && i_seq_res.last;

  // Slot and conversion state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r  <= 1'b0;
      held_r <= 1'b0;
      req_r  <= 1'b0;
      conv_r <= 1'b0;
    end else begin
      if (i_sof0_take) begin
        win_r  <= !(RING_EN && i_rev);
        held_r <= 1'b0;
      end
      if (sof) win_r <= 1'b0;
      if (capture || rev_take) held_r <= 1'b1;
      if (raise) begin
        req_r  <= 1'b1;
        held_r <= 1'b0;
      end
      if (grant) begin
        req_r  <= 1'b0;
        conv_r <= 1'b1;
      end
      if (res_local) conv_r <= 1'b0;
    end
  end

  // Capture data, qualified by held_r and req_r
  always_ff @(posedge i_clk) begin
    if (capture) begin
      raw_r  <= time_now;
      code_r <= i_sof_phase[KEEP_CODE_W-1:0];
    end else if (rev_take) begin
      raw_r  <= last_raw;
      code_r <= last_code;
    end
  end

  // Keep the last start of frame since the last port-0 start of frame, and take
  // it as a reversed capture
  if (RING_EN) begin : g_ring
    logic                   last_valid_r;
    logic                   last_step_r;
    logic                   take_step_r;
    logic [     TS32_W-1:0] last_raw_r;
    logic [KEEP_CODE_W-1:0] last_code_r;
    logic                   last_gbe_r;
    logic                   take_rev_r;
    logic                   conv_rev_r;
    logic                   rev_status_r;
    logic                   last_ready;
    logic                   busy;

    // A start of frame in the clock of the port-0 one opens the next window
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_valid_r <= 1'b0;
      end else begin
        if (i_sof0_take) last_valid_r <= 1'b0;
        if (i_sof_valid) last_valid_r <= 1'b1;
      end
    end

    // Record the window's data, qualified by last_valid_r
    always_ff @(posedge i_clk) begin
      if (i_sof_valid) begin
        last_raw_r  <= time_now;
        last_code_r <= i_sof_phase[KEEP_CODE_W-1:0];
        last_gbe_r  <= gbe;
      end
    end

    // Note a step from the clock of the window's start of frame on, and keep it
    // with the reversed capture, because the measurement counts it too
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_step_r <= 1'b0;
        take_step_r <= 1'b0;
      end else begin
        last_step_r <= i_step || (last_step_r && !i_sof_valid);
        if (capture) take_step_r <= 1'b0;
        if (rev_take) take_step_r <= last_step_r;
      end
    end

    // The slot is busy while its capture waits for the grant, and also when
    // this port-0 start of frame raises the held capture of the last frame
    assign last_ready = i_sof0_take && i_rev && last_valid_r;
    assign busy       = req_r || raise;
    assign rev_take   = last_ready && !busy;
    assign rev_drop   = last_ready && busy;

    // Track the orientation of the held capture, of the running job and of RXk
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        take_rev_r   <= 1'b0;
        conv_rev_r   <= 1'b0;
        rev_status_r <= 1'b0;
      end else begin
        if (capture) take_rev_r <= 1'b0;
        if (rev_take) take_rev_r <= 1'b1;
        if (grant) conv_rev_r <= take_rev_r;
        if (res_local) rev_status_r <= conv_rev_r;
        if (i_start) rev_status_r <= 1'b0;
      end
    end

    assign last_raw     = last_raw_r;
    assign last_code    = last_code_r;
    assign last_gbe     = last_gbe_r;
    assign job_rev      = conv_r ? conv_rev_r : take_rev_r;
    assign o_rev_status = rev_status_r;
    assign o_conv_rev   = conv_rev_r;
    assign o_early_step = take_step_r;
  end else begin : g_no_ring
    logic unused_ring;
    assign unused_ring = ^{i_rev, i_step, RFWD_DEFAULT};
    assign rev_take = 1'b0;
    assign rev_drop = 1'b0;
    assign last_raw = '0;
    assign last_code = '0;
    assign last_gbe = 1'b0;
    assign job_rev = 1'b0;
    assign o_rev_status = 1'b0;
    assign o_conv_rev = 1'b0;
    assign o_early_step = 1'b0;
  end

  // Measurement of this port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_r  <= 1'b0;
      valid_r <= 1'b0;
      rx_r    <= '0;
    end else begin
      if (i_sof0_take || raise) need_r <= 1'b0;
      if (res_local) begin
        rx_r    <= i_seq_res.value[TS32_W-1:0];
        valid_r <= 1'b1;
      end
      if (i_start) begin
        need_r  <= 1'b1;
        valid_r <= 1'b0;
      end
    end
  end

  // Speed of the capture and of the conversion
  if (GBE_EN) begin : g_speed
    logic gbe_r;
    logic conv_gbe_r;
    logic speed_r;

    // The next frame can capture again while this one converts, so the
    // conversion keeps its own copy of the speed from the grant
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        gbe_r      <= 1'b0;
        conv_gbe_r <= 1'b0;
        speed_r    <= 1'b0;
      end else begin
        if (capture) gbe_r <= gbe;
        if (rev_take) gbe_r <= last_gbe;
        if (grant) conv_gbe_r <= gbe_r;
        if (res_local) speed_r <= conv_gbe_r;
        if (i_start) speed_r <= 1'b0;
      end
    end

    assign captured_gbe = gbe_r;
    assign o_speed = speed_r;
  end else begin : g_no_speed
    logic unused_speed;
    assign unused_speed = ^{i_sof_gbe, i_sof_phase, i_meas_speed0, gbe, last_gbe};
    assign captured_gbe = 1'b0;
    assign o_speed = 1'b0;
  end

  // Loop difference, forwarding constant and its speed tag
  if (LOOP_DIFF_EN) begin : g_loop
    logic [WORD_W-1:0] loop_r;
    logic [WORD_W-1:0] fwd_r;
    logic              range_r;
    logic              mismatch;
    logic              res_loop;
    assign res_loop = res_port && i_seq_res.sel == SEL_PORT_LOOP && !mismatch;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        loop_r  <= '0;
        range_r <= 1'b0;
        fwd_r   <= FWD_DEFAULT;
      end else begin
        // Saturate the signed difference to {ns[23:0], frac[7:0]}
        if (res_loop) begin
          if (!i_seq_res.flag[0]) loop_r <= i_seq_res.value[31:0];
          else if (i_seq_res.value[TS_W-1]) loop_r <= 32'h8000_0000;
          else loop_r <= 32'h7FFF_FFFF;
          range_r <= i_seq_res.flag[0];
        end
        if (i_start) range_r <= 1'b0;
        for (int b = 0; b < STRB_W; b++) begin
          if (i_fwd_strobe[b]) fwd_r[8*b+:8] <= i_fwd_data[8*b+:8];
        end
      end
    end

    assign o_loop  = loop_r;
    assign o_fwd   = fwd_r;
    assign o_range = range_r;

    // Hold the reverse forwarding constant
    if (RING_EN) begin : g_rfwd
      logic [WORD_W-1:0] rfwd_r;
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rfwd_r <= RFWD_DEFAULT;
        end else begin
          for (int b = 0; b < STRB_W; b++) begin
            if (i_rfwd_strobe[b]) rfwd_r[8*b+:8] <= i_rfwd_data[8*b+:8];
          end
        end
      end
      assign o_rfwd = rfwd_r;
    end else begin : g_no_rfwd
      logic unused_rfwd;
      assign unused_rfwd = ^{i_rfwd_strobe, i_rfwd_data};
      assign o_rfwd = '0;
    end

    // Compare the speeds with the tag in the grant clock, so a later write of
    // the tag or a new capture leaves the running job alone
    if (GBE_EN) begin : g_tag
      logic [TAG_W-1:0] tag_r;
      logic [TAG_W-1:0] job_tag;
      logic             mismatch_r;
      logic             flag_r;
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          tag_r      <= '0;
          mismatch_r <= 1'b0;
          flag_r     <= 1'b0;
        end else begin
          if (i_tag_write) tag_r <= i_tag_data;
          if (grant) mismatch_r <= {captured_gbe, i_meas_speed0} != job_tag;
          if (i_mismatch_clear) flag_r <= 1'b0;
          if (res_local && mismatch_r) flag_r <= 1'b1;
        end
      end

      assign mismatch   = mismatch_r;
      assign o_tag      = tag_r;
      assign o_mismatch = flag_r;

      // Hold the tag of the reverse constant
      if (RING_EN) begin : g_rtag
        logic [TAG_W-1:0] rtag_r;
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            rtag_r <= '0;
          end else if (i_rtag_write) begin
            rtag_r <= i_rtag_data;
          end
        end
        assign o_rtag  = rtag_r;
        assign job_tag = job_rev ? rtag_r : tag_r;
      end else begin : g_no_rtag
        logic unused_rtag;
        assign unused_rtag = ^{i_rtag_write, i_rtag_data};
        assign o_rtag = '0;
        assign job_tag = tag_r;
      end
    end else begin : g_no_tag
      logic unused_tag;
      assign unused_tag = ^{i_tag_write, i_tag_data, i_mismatch_clear, captured_gbe, i_rtag_write,
                            i_rtag_data};
      assign mismatch = 1'b0;
      assign o_tag = '0;
      assign o_mismatch = 1'b0;
      assign o_rtag = '0;
    end
  end else begin : g_no_loop
    logic unused_loop;
    assign unused_loop = ^{
        i_fwd_strobe,
        i_fwd_data,
        i_tag_write,
        i_tag_data,
        i_mismatch_clear,
        i_meas_t0,
        i_meas_speed0,
        captured_gbe,
        i_seq_res.sel,
        i_seq_res.flag,
        i_rfwd_strobe,
        i_rfwd_data,
        i_rtag_write,
        i_rtag_data
    };
    assign o_loop = '0;
    assign o_fwd = '0;
    assign o_rfwd = '0;
    assign o_rtag = '0;
    assign o_range = 1'b0;
    assign o_tag = '0;
    assign o_mismatch = 1'b0;
  end

  // Request and operands
  seq_opnd_t opnd;
  always_comb begin
    opnd = '0;
    opnd.a = {{(TS_W - TS32_W) {1'b0}}, raw_r};
    opnd.gbe = captured_gbe;
    opnd.code = SOF_CODE_W'(code_r);
    opnd.d = {i_offset, {TS_FRAC_W{1'b0}}};
    opnd.rev = job_rev;
    if (LOOP_DIFF_EN) begin
      opnd.b = {{(TS_W - TS32_W) {1'b0}}, i_meas_t0};
      opnd.c = {{(TS_W - WORD_W) {1'b0}}, job_rev ? o_rfwd : o_fwd};
      opnd.mode = MODE_PORT_LOOP;
    end
  end
  assign o_seq_req  = req_r;
  assign o_seq_opnd = opnd;

  assign o_req      = req_r;
  assign o_conv     = conv_r;
  assign o_need     = need_r;
  assign o_drop     = (sof && req_r) || rev_drop;
  assign o_rev_take = rev_take;
  assign o_raise    = raise;
  assign o_local    = res_local;
  assign o_valid    = valid_r;
  assign o_rx       = rx_r;

`ifndef SYNTHESIS
  // verilator coverage_off
  // One job at a time, raw time held until the grant. The antecedents of the
  // clock before are registers, cleared in reset as disable iff ends their
  // attempts, in place of |=>.
  logic sva_wait_r;
  logic sva_req_prev_r;

  always_ff @(posedge i_clk) begin
    sva_wait_r     <= i_rst_n && req_r && !i_seq_gnt;
    sva_req_prev_r <= i_rst_n && req_r;
  end

  a_port_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_wait_r |-> req_r);
  // The raw time, speed and code in the clock before, for the hold checks.
  // $stable as a comparison with a copy from the clock before, which each instance
  // keeps (Verilator 5.052 takes $stable in a generate loop from another instance)
  logic [                 $bits(raw_r)-1:0] sva_raw_prev_r;
  logic [$bits({captured_gbe, code_r})-1:0] sva_opnd_prev_r;

  always_ff @(posedge i_clk) begin
    sva_raw_prev_r  <= raw_r;
    sva_opnd_prev_r <= {captured_gbe, code_r};
  end

  a_port_raw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_req_prev_r |-> raw_r === sva_raw_prev_r || !req_r);
  a_port_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(req_r && conv_r));

  // The speed and code travel with the raw time
  a_port_opnd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_req_prev_r |-> {captured_gbe, code_r} === sva_opnd_prev_r || !req_r);

  if (RING_EN) begin : g_ring_checks
    // Model the window of reversed captures from the port's own starts of
    // frame and the accepted port-0 ones, as the section Cable redundancy
    // gives it. A start of frame in the clock of the port-0 one opens the next
    // window.
    logic                   sva_win_valid_r;
    logic [     TS32_W-1:0] sva_win_raw_r;
    logic [KEEP_CODE_W-1:0] sva_win_code_r;
    logic                   sva_win_gbe_r;
    logic                   sva_busy;
    logic                   sva_took_r;
    logic [     TS32_W-1:0] sva_took_raw_r;
    logic [KEEP_CODE_W-1:0] sva_took_code_r;
    logic                   sva_took_gbe_r;
    logic                   sva_rev_frame_r;

    // Keep copies of the previous clock for the hold check
    logic [     TS32_W-1:0] sva_raw_r;
    logic [KEEP_CODE_W-1:0] sva_code_r;
    logic                   sva_gbe_r;
    logic                   sva_take_rev_r;
    logic                   sva_req_r;

    // The slot is busy while its capture waits for the grant, or when this
    // port-0 start of frame raises the held capture of the last frame
    assign sva_busy = req_r || raise;

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        sva_win_valid_r <= 1'b0;
        sva_took_r      <= 1'b0;
        sva_rev_frame_r <= 1'b0;
        sva_req_r       <= 1'b0;
      end else begin
        sva_win_valid_r <= i_sof_valid || (sva_win_valid_r && !i_sof0_take);
        sva_took_r      <= i_sof0_take && i_rev && sva_win_valid_r && !sva_busy;
        if (i_sof0_take) sva_rev_frame_r <= i_rev;
        sva_req_r <= req_r;
      end
      if (i_sof_valid) begin
        sva_win_raw_r  <= {i_time.ns[31:0], i_time.frac[FRAC_W-1-:TS_FRAC_W]};
        sva_win_code_r <= i_sof_phase[KEEP_CODE_W-1:0];
        sva_win_gbe_r  <= GBE_EN && i_sof_gbe;
      end
      if (i_sof0_take) begin
        sva_took_raw_r  <= sva_win_raw_r;
        sva_took_code_r <= sva_win_code_r;
        sva_took_gbe_r  <= sva_win_gbe_r;
      end
      sva_raw_r      <= raw_r;
      sva_code_r     <= code_r;
      sva_gbe_r      <= captured_gbe;
      sva_take_rev_r <= g_ring.take_rev_r;

      if (i_rst_n) begin
        // A port-0 start of frame that reverses the port takes the window's
        // start of frame into a free slot, and sets OVERRUN for a busy one
        if (i_sof0_take)
          a_window_take :
          assert (o_rev_take == (i_rev && sva_win_valid_r && !sva_busy) &&
                  o_drop == (i_rev && sva_win_valid_r && sva_busy));

        // A reversed capture holds the time, code and speed of that start of frame
        if (sva_took_r)
          a_reversed_from_window :
          assert (held_r && g_ring.take_rev_r && raw_r == sva_took_raw_r &&
                  code_r == sva_took_code_r && captured_gbe == sva_took_gbe_r);
      end
    end

    // A capture that waits for its grant, including one in its grant clock,
    // is never overwritten by a reversed capture
    a_waiting_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_req_r |-> raw_r == sva_raw_r && code_r == sva_code_r && captured_gbe == sva_gbe_r &&
      g_ring.take_rev_r == sva_take_rev_r);

    // A port reversed for the frame holds no forward capture of it, and a later
    // start of frame on it sets no OVERRUN
    a_reversed_no_forward :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_rev_frame_r |-> (!held_r || g_ring.take_rev_r) && (i_sof0_take || !o_drop));
  end
  // verilator coverage_on
`endif

endmodule
