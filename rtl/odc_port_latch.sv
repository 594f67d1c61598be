// Otley-DC port receive latches

module odc_port_latch
  import odc_pkg::*;
  import odc_seq_pkg::*;
#(
    parameter int          NUM_PORTS    = 4,
    parameter bit          LOOP_DIFF_EN = 1'b1,
    parameter bit          GBE_EN       = 1'b1,
    parameter bit          RING_EN      = 1'b1,
    parameter logic [31:0] FWD_DEFAULT  = 32'h0000_0000,
    parameter logic [31:0] RFWD_DEFAULT = 32'h0000_0000
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic      [      MAX_PORTS-1:0]                 i_sof_valid,
    input  logic      [      MAX_PORTS-1:0]                 i_sof_gbe,
    input  logic      [      MAX_PORTS-1:0][SOF_CODE_W-1:0] i_sof_phase,
    input  logic      [      MAX_PORTS-1:0]                 i_link,
    input  systime_t                                        i_time,
    input  logic                                            i_step,
    input  logic      [               31:0]                 i_delay,
    input  logic      [               63:0]                 i_offset,
    input  reg_req_t                                        i_reg_req,
    output reg_rsp_t                                        o_reg_rsp,
    output logic      [JOB_PORT3:JOB_FRAME]                 o_seq_req,
    input  logic      [JOB_PORT3:JOB_FRAME]                 i_seq_gnt,
    output seq_opnd_t [JOB_PORT3:JOB_FRAME]                 o_seq_opnd,
    input  seq_res_t                                        i_seq_res,
    output logic      [      MAX_PORTS-1:0]                 o_rev,
    output logic      [      MAX_PORTS-1:0]                 o_port_speed,
    output logic                                            o_stale_event,
    output logic                                            o_arm_start,
    output logic                                            o_irq_rx_done,
    output logic                                            o_irq_speed,
    output logic                                            o_irq_link
);

  localparam int LAST_PORT = MAX_PORTS - 1;
  localparam int FRAME_JOB = int'(JOB_FRAME);
  localparam int PORT_JOB = int'(JOB_PORT1) - 1;
  localparam bit LOOP_BUILT = LOOP_DIFF_EN && NUM_PORTS > 1;

  // Read data of the two register units
  reg_rsp_t regs_rsp;
  reg_rsp_t ring_rsp;

  // Code bits kept with a port-0 capture, bit 4 only for gigabit events
  localparam int KEEP_CODE_W = GBE_EN ? SOF_CODE_W : CODE_W;

  // Frame context of port 0
  logic                               frame_busy_r;
  logic                               frame_req_r;
  logic [       TS_W-1:0]             frame_ts_r;
  logic [KEEP_CODE_W-1:0]             frame_code_r;
  logic                               frame_gbe;
  logic                               frame_done_r;
  logic                               frame_step_r;
  logic                               frame_bad_r;

  // Measurement
  logic                               meas_r;
  logic                               meas_cur_r;
  logic                               host_pend_r;
  logic                               rx0_need_r;
  logic                               meas_inval_r;

  // Port 0 result and status
  logic [       TS_W-1:0]             rx0_r;
  logic                               st_done_r;
  logic                               st_invalid_r;
  logic                               st_overrun_r;
  logic                               st_arm_lost_r;
  logic                               st_valid0_r;
  logic                               irq_done_r;

  // Downstream ports as seen by the shared logic, zero where a port is not built
  logic [    LAST_PORT:1]             port_req;
  logic [    LAST_PORT:1]             port_conv;
  logic [    LAST_PORT:1]             port_need;
  logic [    LAST_PORT:1]             port_drop;
  logic [    LAST_PORT:1]             port_raise;
  logic [    LAST_PORT:1]             port_local;
  logic [    LAST_PORT:1]             port_valid;
  logic [    LAST_PORT:1]             port_range;
  logic [    LAST_PORT:1][TS32_W-1:0] port_rx;
  logic [    LAST_PORT:1][      31:0] port_loop;
  logic [    LAST_PORT:1][      31:0] port_fwd;
  logic [    LAST_PORT:1]             port_speed;
  logic [    LAST_PORT:1][       1:0] port_tag;
  logic [    LAST_PORT:1]             port_mismatch;
  logic [    LAST_PORT:1][      31:0] port_rfwd;
  logic [    LAST_PORT:1][       1:0] port_rtag;
  logic [    LAST_PORT:1]             port_rev_status;
  logic [    LAST_PORT:1]             port_early_step;

  // Ring events, named for the cover points
  logic [    LAST_PORT:1]             port_rev;
  logic [    LAST_PORT:1]             rev_capture;
  logic [    LAST_PORT:1]             rev_same_clock;

  // Gigabit status of port 0 and of every port
  logic                               speed0;
  logic                               code_range;
  logic [  MAX_PORTS-1:0]             speed_changed;
  logic [  MAX_PORTS-1:0]             last_speed;

  // Register decode and read data
  logic                               host_arm;
  logic                               dg_arm;
  logic                               clear_done;
  logic                               clear_invalid;
  logic                               clear_overrun;
  logic                               clear_arm_lost;
  logic                               clear_code_range;
  logic [    LAST_PORT:1]             clear_mismatch;
  logic [  MAX_PORTS-1:0]             clear_changed;
  logic [    LAST_PORT:1][       3:0] fwd_strobe;
  logic [    LAST_PORT:1][      31:0] fwd_data;
  logic                               tag_write;
  logic [    LAST_PORT:1][       1:0] tag_data;

  // Ring registers and their read data
  logic [    LAST_PORT:1][       3:0] rfwd_strobe;
  logic [    LAST_PORT:1][      31:0] rfwd_data;
  logic                               rtag_write;
  logic [    LAST_PORT:1][       1:0] rtag_data;
  logic [    LAST_PORT:1]             rev;
  logic [    LAST_PORT:1]             rev_active;

  odc_port_regs u_regs (
      .i_reg_req         (i_reg_req),
      .o_reg_rsp         (regs_rsp),
      .o_host_arm        (host_arm),
      .o_dg_arm          (dg_arm),
      .o_clear_done      (clear_done),
      .o_clear_invalid   (clear_invalid),
      .o_clear_overrun   (clear_overrun),
      .o_clear_arm_lost  (clear_arm_lost),
      .o_clear_code_range(clear_code_range),
      .o_clear_mismatch  (clear_mismatch),
      .o_clear_changed   (clear_changed),
      .o_fwd_strobe      (fwd_strobe),
      .o_fwd_data        (fwd_data),
      .o_tag_write       (tag_write),
      .o_tag_data        (tag_data),
      .i_armed           (meas_r),
      .i_host_pend       (host_pend_r),
      .i_done            (st_done_r),
      .i_invalid         (st_invalid_r),
      .i_overrun         (st_overrun_r),
      .i_arm_lost        (st_arm_lost_r),
      .i_code_range      (code_range),
      .i_valid           ({port_valid, st_valid0_r}),
      .i_loop_range      (port_range),
      .i_speed           ({port_speed, speed0}),
      .i_mismatch        (port_mismatch),
      .i_speed_changed   (speed_changed),
      .i_rx0             (rx0_r),
      .i_rx              (port_rx),
      .i_loop            (port_loop),
      .i_fwd             (port_fwd),
      .i_tag             (port_tag)
  );

  // Merge the read data, each group answered by one unit
  assign o_reg_rsp = regs_rsp | ring_rsp;

  // Decode sequencer results
  logic            res_frame;
  logic            res_frame_t0;
  logic            res_frame_local;
  logic [TS_W-1:0] res_value;
  assign res_value = i_seq_res.value;
  assign res_frame = i_seq_res.valid && i_seq_res.job == JOB_FRAME;
  assign res_frame_t0 = res_frame && i_seq_res.sel == SEL_FRAME_T0;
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
                     (commit0_res && step_now) || (|port_raise && step_now) ||
                     |(port_raise & port_early_step);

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
      frame_code_r <= i_sof_phase[0][KEEP_CODE_W-1:0];
    end else if (res_frame_local) begin
      frame_ts_r <= res_value;
    end
  end

  // Port-0 speed of the frame and of the measurement
  if (GBE_EN) begin : g_speed0
    logic frame_gbe_r;
    logic speed0_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        frame_gbe_r <= 1'b0;
        speed0_r    <= 1'b0;
      end else begin
        if (sof0_take) frame_gbe_r <= i_sof_gbe[0];
        if (commit0) speed0_r <= frame_gbe_r;
        if (start_any) speed0_r <= commit0_arm && frame_gbe_r;
      end
    end
    assign frame_gbe = frame_gbe_r;
    assign speed0    = speed0_r;
  end else begin : g_no_speed0
    assign frame_gbe = 1'b0;
    assign speed0    = 1'b0;
  end

  // Code range, speed changes and their interrupt
  if (GBE_EN) begin : g_speed
    odc_port_speed #(
        .NUM_PORTS(NUM_PORTS)
    ) u_speed (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_sof_valid    (i_sof_valid),
        .i_sof_gbe      (i_sof_gbe),
        .i_sof_phase    (i_sof_phase),
        .i_range_clear  (clear_code_range),
        .i_changed_clear(clear_changed),
        .o_code_range   (code_range),
        .o_speed_changed(speed_changed),
        .o_speed        (last_speed),
        .o_irq_speed    (o_irq_speed)
    );
  end else begin : g_no_speed
    logic unused_speed;
    assign unused_speed = ^{
        i_sof_gbe, i_sof_phase[0][SOF_CODE_W-1:KEEP_CODE_W], clear_code_range, clear_changed
    };
    assign code_range = 1'b0;
    assign speed_changed = '0;
    assign last_speed = '0;
    assign o_irq_speed = 1'b0;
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
      if (clear_done) st_done_r <= 1'b0;
      if (clear_invalid) st_invalid_r <= 1'b0;
      if (clear_overrun) st_overrun_r <= 1'b0;
      if (clear_arm_lost) st_arm_lost_r <= 1'b0;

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
  if (NUM_PORTS < 2) begin : g_no_ports
    logic unused_tag_write;
    assign unused_tag_write = ^{tag_write, rtag_write};
  end

  // Orientation, links and the events of a stale delay
  odc_port_ring #(
      .NUM_PORTS(NUM_PORTS),
      .RING_EN  (RING_EN)
  ) u_ring (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link       (i_link),
      .i_sof0_take  (sof0_take),
      .i_start      (start_any),
      .i_reg_req    (i_reg_req),
      .o_reg_rsp    (ring_rsp),
      .o_rfwd_strobe(rfwd_strobe),
      .o_rfwd_data  (rfwd_data),
      .o_rtag_write (rtag_write),
      .o_rtag_data  (rtag_data),
      .i_rfwd       (port_rfwd),
      .i_rtag       (port_rtag),
      .i_rev_status (port_rev_status),
      .o_rev        (rev),
      .o_rev_active (rev_active),
      .o_stale_event(o_stale_event),
      .o_arm_start  (o_arm_start),
      .o_irq_link   (o_irq_link)
  );

  assign o_rev = {rev_active, 1'b0};

  // Name a start of frame on a reversed port in the clock of an accepted port-0
  // one. Only the cover points read it, rev_capture and port_rev.
  logic unused_cover;
  assign rev_same_clock = i_sof_valid[LAST_PORT:1] & rev_active & {LAST_PORT{sof0_take}};
  assign unused_cover   = ^{rev_same_clock, rev_capture, port_rev};

  // Pass the speed of each port's last start of frame to the delay's speed record
  if (RING_EN) begin : g_port_speed
    assign o_port_speed = last_speed;
  end else begin : g_no_port_speed
    logic unused_last_speed;
    assign unused_last_speed = ^{last_speed, RFWD_DEFAULT};
    assign o_port_speed = '0;
  end

  for (genvar k = 1; k <= LAST_PORT; k++) begin : g_port
    if (k < NUM_PORTS) begin : g_built
      odc_port_slot #(
          .JOB         (job_e'(PORT_JOB + k)),
          .LOOP_DIFF_EN(LOOP_DIFF_EN),
          .GBE_EN      (GBE_EN),
          .RING_EN     (RING_EN),
          .FWD_DEFAULT (FWD_DEFAULT),
          .RFWD_DEFAULT(RFWD_DEFAULT)
      ) u_slot (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_sof_valid     (i_sof_valid[k]),
          .i_sof_gbe       (i_sof_gbe[k]),
          .i_sof_phase     (i_sof_phase[k]),
          .i_time          (i_time),
          .i_step          (i_step),
          .i_sof0_take     (sof0_take),
          .i_rev           (rev[k]),
          .i_commit0_res   (commit0_res),
          .i_meas          (meas_r),
          .i_start         (start_any),
          .i_t0_ok         (t0_ok),
          .i_meas_t0       (meas_t0),
          .i_meas_speed0   (speed0),
          .i_offset        (i_offset),
          .i_fwd_strobe    (fwd_strobe[k]),
          .i_fwd_data      (fwd_data[k]),
          .i_tag_write     (tag_write),
          .i_tag_data      (tag_data[k]),
          .i_rfwd_strobe   (rfwd_strobe[k]),
          .i_rfwd_data     (rfwd_data[k]),
          .i_rtag_write    (rtag_write),
          .i_rtag_data     (rtag_data[k]),
          .i_mismatch_clear(clear_mismatch[k]),
          .o_seq_req       (o_seq_req[PORT_JOB+k]),
          .i_seq_gnt       (i_seq_gnt[PORT_JOB+k]),
          .o_seq_opnd      (o_seq_opnd[PORT_JOB+k]),
          .i_seq_res       (i_seq_res),
          .o_req           (port_req[k]),
          .o_conv          (port_conv[k]),
          .o_need          (port_need[k]),
          .o_drop          (port_drop[k]),
          .o_raise         (port_raise[k]),
          .o_local         (port_local[k]),
          .o_valid         (port_valid[k]),
          .o_range         (port_range[k]),
          .o_rx            (port_rx[k]),
          .o_loop          (port_loop[k]),
          .o_fwd           (port_fwd[k]),
          .o_speed         (port_speed[k]),
          .o_tag           (port_tag[k]),
          .o_mismatch      (port_mismatch[k]),
          .o_rfwd          (port_rfwd[k]),
          .o_rtag          (port_rtag[k]),
          .o_rev_status    (port_rev_status[k]),
          .o_rev_take      (rev_capture[k]),
          .o_conv_rev      (port_rev[k]),
          .o_early_step    (port_early_step[k])
      );
    end else begin : g_absent
      logic unused_port;
      assign unused_port = ^{
          i_sof_valid[k],
          i_sof_gbe[k],
          i_sof_phase[k],
          i_seq_gnt[PORT_JOB+k],
          fwd_strobe[k],
          fwd_data[k],
          tag_data[k],
          clear_mismatch[k],
          rev[k],
          rfwd_strobe[k],
          rfwd_data[k],
          rtag_data[k]
      };
      assign o_seq_req[PORT_JOB+k] = 1'b0;
      assign o_seq_opnd[PORT_JOB+k] = '0;
      assign port_req[k] = 1'b0;
      assign port_conv[k] = 1'b0;
      assign port_need[k] = 1'b0;
      assign port_drop[k] = 1'b0;
      assign port_raise[k] = 1'b0;
      assign port_local[k] = 1'b0;
      assign port_valid[k] = 1'b0;
      assign port_range[k] = 1'b0;
      assign port_rx[k] = '0;
      assign port_loop[k] = '0;
      assign port_fwd[k] = '0;
      assign port_speed[k] = 1'b0;
      assign port_tag[k] = '0;
      assign port_mismatch[k] = 1'b0;
      assign port_rfwd[k] = '0;
      assign port_rtag[k] = '0;
      assign port_rev_status[k] = 1'b0;
      assign rev_capture[k] = 1'b0;
      assign port_rev[k] = 1'b0;
      assign port_early_step[k] = 1'b0;
    end
  end

  // Frame job request and operands
  seq_opnd_t frame_opnd;
  always_comb begin
    frame_opnd = '0;
    frame_opnd.a = frame_ts_r;
    frame_opnd.gbe = frame_gbe;
    frame_opnd.code = SOF_CODE_W'(frame_code_r);
    frame_opnd.b = {{(TS_W - 32) {1'b0}}, i_delay};
    frame_opnd.c = {i_offset, {TS_FRAC_W{1'b0}}};
  end
  assign o_seq_req[FRAME_JOB] = frame_req_r;
  assign o_seq_opnd[FRAME_JOB] = frame_opnd;

  assign o_irq_rx_done = irq_done_r;

`ifndef SYNTHESIS
  // verilator coverage_off
  // One frame job at a time, operands held until the grant. The antecedents
  // of the clock before are registers, cleared in reset as disable iff ends
  // their attempts, in place of |=> and of the second clock of a sequence.
  logic sva_frame_wait_r;
  logic sva_frame_gnt_r;

  always_ff @(posedge i_clk) begin
    sva_frame_wait_r <= i_rst_n && o_seq_req[FRAME_JOB] && !i_seq_gnt[FRAME_JOB];
    sva_frame_gnt_r  <= i_rst_n && i_seq_gnt[FRAME_JOB] && o_seq_req[FRAME_JOB];
  end

  a_frame_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_frame_wait_r |-> o_seq_req[FRAME_JOB]);
  // The frame operands in the clock before, for the hold check.
  // $stable as a comparison with a copy from the clock before, which each instance
  // keeps (Verilator 5.052 takes $stable in a generate loop from another instance)
  logic [  $bits(frame_ts_r)-1:0] sva_frame_ts_prev_r;
  logic [$bits(frame_code_r)-1:0] sva_frame_code_prev_r;

  always_ff @(posedge i_clk) begin
    sva_frame_ts_prev_r   <= frame_ts_r;
    sva_frame_code_prev_r <= frame_code_r;
  end

  a_frame_opnd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_frame_wait_r |-> frame_ts_r === sva_frame_ts_prev_r &&
    frame_code_r === sva_frame_code_prev_r);
  // The grant clock itself is checked at once, and the clock after it through
  // the register of a grant that met its request
  a_frame_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seq_req[FRAME_JOB] || !i_seq_gnt[FRAME_JOB]) && !(sva_frame_gnt_r && o_seq_req[FRAME_JOB]));
  a_frame_no_req_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_req[FRAME_JOB] |-> frame_busy_r);

  // Port-0 starts of frame keep the byte-interface spacing. Tests that break it
  // on purpose switch this one assertion off.
  a_sof0_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sof_valid[0] |=> !i_sof_valid[0] [* (2 * SEQ_BUDGET - 1)]);

  // Port jobs read t0 and the port-0 speed after their grant, so both hold
  // while one is open
  if (LOOP_BUILT) begin : g_t0_checks
    logic [$bits(meas_t0)-1:0] sva_meas_t0_prev_r;
    logic                      sva_speed0_prev_r;
    logic                      sva_port_open_r;

    always_ff @(posedge i_clk) begin
      sva_meas_t0_prev_r <= meas_t0;
      sva_speed0_prev_r  <= speed0;
      sva_port_open_r    <= i_rst_n && (|port_req || |(port_conv & ~port_local));
    end

    a_meas_t0_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_port_open_r |-> meas_t0 === sva_meas_t0_prev_r && speed0 === sva_speed0_prev_r);
  end

  // Nothing of the gigabit ports without them: CODE_RANGE, SPEED,
  // TAG_MISMATCH and SPEED_CHANGED of RX_STATUS and all of FWD_SPEED read zero
  if (!GBE_EN) begin : g_no_gbe_checks
    localparam logic [31:0] SVA_GBE_STATUS = 32'h0FEF_0010;

    a_no_gbe_status :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_reg_req.addr[11:3] == REG_RX_ARM[11:3]) ? ((o_reg_rsp.rdata[63:32] & SVA_GBE_STATUS) == '0)
      : ((i_reg_req.addr[11:3] != REG_FWD3[11:3]) || (o_reg_rsp.rdata[63:32] == '0)));
  end

  // Completion pulses once per measurement
  logic sva_done_r;

  always @(posedge i_clk) begin
    sva_done_r <= i_rst_n && o_irq_rx_done;

    if (i_rst_n && sva_done_r) a_done_once : assert (!o_irq_rx_done);
  end

  // RX_STATUS REV takes the orientation of the conversion that writes RXk, and
  // the arm event of a stale delay follows exactly the clocks in which a
  // measurement starts
  if (RING_EN) begin : g_ring_checks
    logic [LAST_PORT:1] sva_local_r;
    logic [LAST_PORT:1] sva_rev_r;
    logic               sva_start_r;
    logic               sva_armed_r;
    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        sva_local_r <= '0;
        sva_start_r <= 1'b0;
        sva_armed_r <= 1'b0;
      end else begin
        sva_local_r <= port_local;
        sva_start_r <= start_any;
        sva_armed_r <= meas_r;
      end
      sva_rev_r <= port_rev;

      if (i_rst_n && !sva_start_r)
        a_rev_status : assert ((sva_local_r & (port_rev_status ^ sva_rev_r)) == '0);

      // A start shows as ARMED rising, or as ARMED staying set in the clock of
      // a completion
      if (i_rst_n)
        a_arm_start : assert (o_arm_start == (meas_r && (!sva_armed_r || o_irq_rx_done)));
    end
  end
  // verilator coverage_on
`endif

endmodule
