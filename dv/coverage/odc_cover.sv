// Otley-DC cover points

module odc_cover
  import odc_pkg::*;
#(
    parameter bit PTP_EN = 1'b1
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                 [      NUM_IRQ-1:0] i_irq_event,
    input ctrl_t                                    i_ctrl,
    input logic                                     i_dg_valid,
    input logic                 [             11:0] i_dg_addr,
    input logic                                     i_dg_read,
    input logic                                     i_dg_write,
    input logic                 [             10:0] i_dg_err_set,
    input logic                                     i_dg_end_early,
    input logic                                     i_dg_frame_ok,
    input logic                 [MAX_PORTS-1:1]     i_port_local,
    input logic                 [       TS_W-1:0]   i_port_value,
    input logic                 [     TS32_W-1:0]   i_port_t0,
    input logic                 [              1:0] i_sync_mode,
    input logic                 [             15:0] i_sync_div,
    input logic                                     i_sync0_pulse,
    input logic                                     i_sync1_pulse,
    input logic                                     i_sync_start_late,
    input logic                 [NUM_LATCH_SLOTS-1:0] i_latch_landed,
    input logic                 [    MAX_LATCH-1:0] i_latch_cont,
    input logic                 [              1:0] i_monitor_state,
    input logic                                     i_tdiff_valid,
    input logic                 [             31:0] i_tdiff,
    input logic                                     i_servo_commit,
    input logic                                     i_servo_move,
    input logic                 [              1:0] i_servo_windup_new,
    input logic                                     i_servo_slewed,
    input logic                                     i_servo_integrate,
    input logic                                     i_servo_hold,
    input logic                                     i_port_speed0,
    input logic                 [MAX_PORTS-1:1]     i_port_speed,
    input logic                                     i_code_range,
    input logic                 [MAX_PORTS-1:1]     i_tag_mismatch,
    input logic                 [    MAX_PORTS-1:0] i_speed_changed,
    input logic                                     i_ring_en,
    input logic                 [              2:0] i_num_ports,
    input logic                 [    MAX_PORTS-1:0] i_link,
    input logic                                     i_dg_frame_end,
    input logic                                     i_dg_frame_circ,
    input logic                 [    MAX_PORTS-1:1] i_rev_active,
    input logic                 [    MAX_PORTS-1:1] i_port_rev,
    input logic                 [    MAX_PORTS-1:1] i_rev_same_clock,
    input logic                 [    MAX_PORTS-1:1] i_rev_capture,
    input logic                                     i_delay_stale,
    input logic                                     i_ring_commit,
    input logic                                     i_speed_drop_rev,
    input reg_req_t                                 i_reg_req,
    input logic                                     i_arm_start,
    input logic                 [    MAX_LATCH-1:0] i_latch_ptp,
    input logic                                     i_pair_dg,
    input logic                                     i_ptp_step,
    input logic                 [NUM_LATCH_SLOTS-1:0] i_latch_slot_domain,
    input logic                 [NUM_LATCH_SLOTS-1:0] i_latch_domain,
    input logic                 [NUM_LATCH_SLOTS-1:0] i_latch_stepped
);

  // Monitor states as SERVO_STATUS reads them
  localparam logic [1:0] FREE_RUN = 2'd0;
  localparam logic [1:0] ACQUIRE = 2'd1;
  localparam logic [1:0] TRACK = 2'd2;
  localparam logic [1:0] HOLDOVER = 2'd3;

  // SYNC modes of SYNC_CTRL
  localparam logic [1:0] MODE_CYCLIC = 2'd0;
  localparam logic [1:0] MODE_SINGLE = 2'd1;
  localparam logic [1:0] MODE_ACK = 2'd2;

  // Servo windup flags
  localparam logic [1:0] WIND_HIGH = 2'b01;
  localparam logic [1:0] WIND_LOW = 2'b10;

  // A returning reference counts as a step when its first difference is at
  // least 500 ns, and a loss counts as long after 500 cycles of 31.25 us
  localparam logic [31:0] RETURN_STEP_TS = 32'(500 * 256);
  localparam longint unsigned LONG_HOLDOVER_CLOCKS = 64'd8_333_334;

  // Count clocks in holdover and keep the last applied difference
  longint unsigned holdover_clocks;
  logic      [31:0] tdiff_abs;
  logic             long_return;
  logic      [ 1:0] state_prev;

  always_ff @(posedge i_clk) begin
    state_prev <= i_monitor_state;
    if (!i_rst_n || i_monitor_state != HOLDOVER) holdover_clocks <= 0;
    else holdover_clocks <= holdover_clocks + 1;
    if (i_tdiff_valid) tdiff_abs <= i_tdiff[31] ? -i_tdiff : i_tdiff;
    long_return <= i_rst_n && (state_prev == HOLDOVER) && (i_monitor_state == ACQUIRE)
        && (holdover_clocks >= LONG_HOLDOVER_CLOCKS) && (tdiff_abs >= RETURN_STEP_TS);
  end

  // Any downstream port converted below port 0 in the low 32 bits
  logic port_wrap;
  always_comb begin
    port_wrap = 1'b0;
    for (int k = 1; k < MAX_PORTS; k++) begin
      if (i_port_local[k] && (i_port_value[TS32_W-1:0] < i_port_t0)) port_wrap = 1'b1;
    end
  end

  // Link level changes of built ports, from the second clock after reset on,
  // as the block counts them
  logic [MAX_PORTS-1:0] link_prev;
  logic                 link_seen;
  logic [MAX_PORTS-1:0] link_change;
  logic [MAX_PORTS-1:0] ports_built;

  always_ff @(posedge i_clk) begin
    link_prev <= i_link;
    link_seen <= i_rst_n;
  end

  always_comb begin
    for (int p = 0; p < MAX_PORTS; p++) ports_built[p] = p < int'(i_num_ports);
    link_change = (i_rst_n && link_seen && i_ring_en) ? (i_link ^ link_prev) & ports_built : '0;
  end

  // Running measurement, from its start to its completion
  logic meas_running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) meas_running <= 1'b0;
    else if (i_arm_start) meas_running <= 1'b1;
    else if (i_irq_event[IRQ_RX_DONE]) meas_running <= 1'b0;
  end

  // Write of RING byte 0x14C on the register path, by host or datagram commit
  logic ring_write;
  assign ring_write = i_reg_req.wr && (i_reg_req.addr[11:3] == REG_RING[11:3])
      && i_reg_req.wstrb[4];

  // Reference node reading and writing system time in one strobe
  logic ref_read_write;
  assign ref_read_write = i_dg_valid && i_dg_read && i_dg_write && i_ctrl.reference
      && (i_dg_addr >= REG_SYSTIME_LO) && (i_dg_addr < REG_SYSTIME_HI + 12'd4);

  // Host accesses of the PTP block on the register path
  localparam logic signed [TRIM_W-1:0] PTP_TRIM_MAX = TRIM_W'(TRIM_CLAMP_MAX);

  logic                     host_write64;
  logic                     trim_write;
  logic signed [TRIM_W-1:0] trim_value;
  logic        [       2:0] trim_range;
  logic                     time_read;
  logic                     frac_read;
  logic                     ptp_load;
  logic                     ptp_step;

  assign host_write64 = i_reg_req.wr && !i_reg_req.dg && (i_reg_req.wstrb[7:4] != '0);
  assign trim_write = host_write64 && (i_reg_req.addr == REG_PTP_TRIM[11:2]);
  assign trim_value = i_reg_req.wdata[63:32];

  // A datagram reads a whole group, from the word of its first byte
  assign time_read = i_reg_req.rd && (i_reg_req.dg ? i_reg_req.addr[11:3] == REG_PTP_TIME_LO[11:3]
      : i_reg_req.addr == REG_PTP_TIME_LO[11:2]);
  assign frac_read = i_reg_req.rd && (i_reg_req.dg ? i_reg_req.addr[11:3] == REG_PTP_TIME_FRAC[11:3]
      : i_reg_req.addr == REG_PTP_TIME_FRAC[11:2]);
  assign ptp_load = host_write64 && (i_reg_req.addr[11:3] == REG_PTP_LOAD_LO[11:3]);
  assign ptp_step = host_write64 && (i_reg_req.addr[11:3] == REG_PTP_STEP_LO[11:3]);

  // Sort a written trim: below the clamp, negative, zero, positive, above
  always_comb begin
    if (trim_value < -PTP_TRIM_MAX) trim_range = 3'd0;
    else if (trim_value < 0) trim_range = 3'd1;
    else if (trim_value == 0) trim_range = 3'd2;
    else if (trim_value <= PTP_TRIM_MAX) trim_range = 3'd3;
    else trim_range = 3'd4;
  end

  // Follow each load and step request to its strobe, three clocks after the
  // request, to tell which kind of step a strobe carries
  localparam int STROBE_DELAY = 3;

  typedef struct packed {
    logic host_load;
    logic host_step;
    logic offset_step;
    logic ptp_load;
    logic ptp_step;
  } step_kind_t;

  step_kind_t request_kind;
  step_kind_t request_kind_q[STROBE_DELAY];
  step_kind_t strobe_kind;

  always_comb begin
    request_kind.host_load = i_reg_req.wr && (i_reg_req.wstrb[7:4] != '0)
        && (i_reg_req.addr[11:3] == REG_LOAD_LO[11:3]);
    request_kind.host_step = i_reg_req.wr && (i_reg_req.wstrb[7:4] != '0)
        && (i_reg_req.addr[11:3] == REG_STEP_LO[11:3]);
    request_kind.offset_step = i_reg_req.wr && (i_reg_req.addr[11:3] == REG_OFFSET_LO[11:3]);
    request_kind.ptp_load = ptp_load;
    request_kind.ptp_step = ptp_step;
  end

  always_ff @(posedge i_clk) begin
    request_kind_q[0] <= i_rst_n ? request_kind : '0;
    for (int d = 1; d < STROBE_DELAY; d++) request_kind_q[d] <= request_kind_q[d-1];
  end

  always_comb begin
    strobe_kind = request_kind_q[STROBE_DELAY-1];
    strobe_kind.host_load &= i_irq_event[IRQ_STEP];
    strobe_kind.host_step &= i_irq_event[IRQ_STEP];
    strobe_kind.offset_step &= i_irq_event[IRQ_STEP];
    strobe_kind.ptp_load &= i_ptp_step;
    strobe_kind.ptp_step &= i_ptp_step;
  end

  // Arms, captures and STALE of the time pair, which only a build with
  // PTP_EN has. The names reach up into the top level that binds this module.
  logic host_arm;
  logic datagram_arm;
  logic arm_accepted;
  logic arm_mode;
  logic capture;
  logic capture_edge;
  logic stale_set;
  logic stale_cleared;

  if (PTP_EN) begin : g_pair
    assign host_arm = u_ptp.g_ptp.u_pair.i_host_arm;
    assign datagram_arm = u_ptp.g_ptp.u_pair.dg_act.valid;
    assign arm_accepted = u_ptp.g_ptp.u_pair.arm;
    assign arm_mode = u_ptp.g_ptp.u_pair.arm_mode;
    assign capture = u_ptp.g_ptp.u_pair.capture;
    assign capture_edge = u_ptp.g_ptp.u_pair.capture_edge;
    assign stale_set = u_ptp.g_ptp.u_pair.step_seen && !u_ptp.g_ptp.u_pair.arm
        && !u_ptp.g_ptp.u_pair.stale_r;
    assign stale_cleared = u_ptp.g_ptp.u_pair.arm && u_ptp.g_ptp.u_pair.stale_r;
  end else begin : g_no_pair
    assign host_arm = 1'b0;
    assign datagram_arm = 1'b0;
    assign arm_accepted = 1'b0;
    assign arm_mode = 1'b0;
    assign capture = 1'b0;
    assign capture_edge = 1'b0;
    assign stale_set = 1'b0;
    assign stale_cleared = 1'b0;
  end

  // Mark the clock after a LATCH landing, when its status reads
  logic [NUM_LATCH_SLOTS-1:0] latch_landed_prev;
  always_ff @(posedge i_clk) latch_landed_prev <= i_rst_n ? i_latch_landed : '0;

  // Each covergroup takes its values as sample() arguments, because Verilator
  // 5.052 samples the signals of one instance for every instance of a module
  // when a covergroup reads them itself

  // SYNC modes and the past-start rule
  covergroup cg_sync with function sample (
      logic active,
      logic [1:0] mode,
      logic sync0_pulse,
      logic div_one,
      logic sync1_pulse,
      logic start_late
  );
    option.per_instance = 0;
    sync0_mode: coverpoint mode iff (active && sync0_pulse) {
      bins cyclic = {MODE_CYCLIC};
      bins single = {MODE_SINGLE};
      bins ack = {MODE_ACK};
    }
    sync1_kind: coverpoint div_one iff (active && sync1_pulse) {
      bins multiple = {1'b0};
      bins shift = {1'b1};
    }
    start_late: coverpoint start_late iff (active) {bins set = (1'b0 => 1'b1);}
  endgroup

  // LATCH single and continuous on both edges of both inputs
  covergroup cg_latch with function sample (
      logic active,
      logic [NUM_LATCH_SLOTS-1:0] landed,
      logic [MAX_LATCH-1:0] cont
  );
    option.per_instance = 0;
    input0_rise: coverpoint cont[0] iff (active && landed[0]) {
      bins single = {1'b0}; bins continuous = {1'b1};
    }
    input0_fall: coverpoint cont[0] iff (active && landed[1]) {
      bins single = {1'b0}; bins continuous = {1'b1};
    }
    input1_rise: coverpoint cont[1] iff (active && landed[2]) {
      bins single = {1'b0}; bins continuous = {1'b1};
    }
    input1_fall: coverpoint cont[1] iff (active && landed[3]) {
      bins single = {1'b0}; bins continuous = {1'b1};
    }
  endgroup

  // Monitor states and transitions
  covergroup cg_monitor with function sample (
      logic active,
      logic [1:0] monitor_state,
      logic reference_return
  );
    option.per_instance = 0;
    state: coverpoint monitor_state iff (active) {
      bins free_run = {FREE_RUN};
      bins acquire = {ACQUIRE};
      bins track = {TRACK};
      bins holdover = {HOLDOVER};
    }
    // Transition bins hold literal values, because a parameter in one stops
    // the Verilator 5.052 build with an internal error
    transition: coverpoint monitor_state iff (active) {
      bins free_run_to_acquire = (2'd0 => 2'd1);
      bins acquire_to_track = (2'd1 => 2'd2);
      bins track_to_acquire = (2'd2 => 2'd1);
      bins acquire_to_holdover = (2'd1 => 2'd3);
      bins track_to_holdover = (2'd2 => 2'd3);
      bins holdover_to_acquire = (2'd3 => 2'd1);
      bins acquire_to_free_run = (2'd1 => 2'd0);
      bins track_to_free_run = (2'd2 => 2'd0);
      bins holdover_to_free_run = (2'd3 => 2'd0);
    }
    reference_return: coverpoint reference_return iff (active) {
      bins after_long_loss_with_step = {1'b1};
    }
  endgroup

  // Servo limits in action
  covergroup cg_servo with function sample (
      logic active,
      logic update,
      logic [1:0] windup_new,
      logic commit,
      logic slewed,
      logic integrate,
      logic hold
  );
    option.per_instance = 0;
    clamp: coverpoint windup_new iff (active && update) {
      bins high = {WIND_HIGH};
      bins low = {WIND_LOW};
    }
    slew: coverpoint slewed iff (active && commit) {bins limited = {1'b1};}
    anti_windup: coverpoint hold iff (active && integrate) {bins held = {1'b1};}
  endgroup

  // Datagram engine errors, one per DG_STATUS bit
  covergroup cg_dg_status with function sample (logic active, logic [7:0] err_set);
    option.per_instance = 0;
    not_ready: coverpoint err_set[0] iff (active) {bins set = {1'b1};}
    spacing: coverpoint err_set[1] iff (active) {bins set = {1'b1};}
    bad_frame: coverpoint err_set[2] iff (active) {bins set = {1'b1};}
    abort: coverpoint err_set[3] iff (active) {bins set = {1'b1};}
    partial: coverpoint err_set[4] iff (active) {bins set = {1'b1};}
    stale: coverpoint err_set[5] iff (active) {bins set = {1'b1};}
    range: coverpoint err_set[6] iff (active) {bins set = {1'b1};}
    ignored: coverpoint err_set[7] iff (active) {bins set = {1'b1};}
  endgroup

  // Datagram engine with gigabit ports: a speed drop, and early frame ends of both kinds
  covergroup cg_dg_gbe with function sample (
      logic active,
      logic speed_drop,
      logic end_early,
      logic frame_ok
  );
    option.per_instance = 0;
    speed: coverpoint speed_drop iff (active) {bins dropped = {1'b1};}
    early_end: coverpoint frame_ok iff (active && end_early) {
      bins bad = {1'b0}; bins good = {1'b1};
    }
  endgroup

  // Corner cases of the frame
  covergroup cg_corner with function sample (
      logic active,
      logic port_wrap,
      logic ref_read_write
  );
    option.per_instance = 0;
    port_wrap32: coverpoint port_wrap iff (active) {bins wrapped = {1'b1};}
    reference_read_write: coverpoint ref_read_write iff (active) {bins same_strobe = {1'b1};}
  endgroup

  // Every interrupt source
  covergroup cg_irq with function sample (
      logic active,
      logic ptp_active,
      logic [NUM_IRQ-1:0] irq_event
  );
    option.per_instance = 0;
    sync0: coverpoint irq_event[IRQ_SYNC0] iff (active) {bins raised = {1'b1};}
    sync1: coverpoint irq_event[IRQ_SYNC1] iff (active) {bins raised = {1'b1};}
    sync_err: coverpoint irq_event[IRQ_SYNC_ERR] iff (active) {bins raised = {1'b1};}
    sync_overrun: coverpoint irq_event[IRQ_SYNC_OVERRUN] iff (active) {bins raised = {1'b1};}
    rx_done: coverpoint irq_event[IRQ_RX_DONE] iff (active) {bins raised = {1'b1};}
    time_diff: coverpoint irq_event[IRQ_TIME_DIFF] iff (active) {bins raised = {1'b1};}
    dg_err: coverpoint irq_event[IRQ_DG_ERR] iff (active) {bins raised = {1'b1};}
    latch0: coverpoint irq_event[IRQ_LATCH0] iff (active) {bins raised = {1'b1};}
    latch1: coverpoint irq_event[IRQ_LATCH1] iff (active) {bins raised = {1'b1};}
    latch_overrun: coverpoint irq_event[IRQ_LATCH_OVERRUN] iff (active) {bins raised = {1'b1};}
    lock: coverpoint irq_event[IRQ_LOCK] iff (active) {bins raised = {1'b1};}
    phase_alarm: coverpoint irq_event[IRQ_PHASE_ALARM] iff (active) {bins raised = {1'b1};}
    freq_alarm: coverpoint irq_event[IRQ_FREQ_ALARM] iff (active) {bins raised = {1'b1};}
    ref_lost: coverpoint irq_event[IRQ_REF_LOST] iff (active) {bins raised = {1'b1};}
    step: coverpoint irq_event[IRQ_STEP] iff (active) {bins raised = {1'b1};}
    speed: coverpoint irq_event[IRQ_SPEED] iff (active) {bins raised = {1'b1};}
    link: coverpoint irq_event[IRQ_LINK] iff (active) {bins raised = {1'b1};}
    pair: coverpoint irq_event[IRQ_PAIR] iff (ptp_active) {bins raised = {1'b1};}
  endgroup

  // Cable redundancy: link changes per port, both orientations of each
  // port's conversion, reversed captures and the same-clock case, the drops
  // of the addition, the stale flag, the RING commit by datagram and the
  // circulating mark against the orientation at good frame ends, and RING
  // written by host and by datagram while a measurement runs
  covergroup cg_ring with function sample (
      logic active,
      logic [MAX_PORTS-1:0] link_change,
      logic [MAX_PORTS-1:1] converted,
      logic [MAX_PORTS-1:1] port_rev,
      logic [MAX_PORTS-1:1] rev_capture,
      logic [MAX_PORTS-1:1] same_clock,
      logic [10:9] err_set,
      logic speed_drop_rev,
      logic delay_stale,
      logic ring_commit,
      logic frame_end_good,
      logic [1:0] mark_orient,
      logic ring_write,
      logic ring_write_dg,
      logic meas_running
  );
    option.per_instance = 0;
    port0_link: coverpoint link_change[0] iff (active) {bins changed = {1'b1};}
    port1_link: coverpoint link_change[1] iff (active) {bins changed = {1'b1};}
    port2_link: coverpoint link_change[2] iff (active) {bins changed = {1'b1};}
    port3_link: coverpoint link_change[3] iff (active) {bins changed = {1'b1};}
    port1_orientation: coverpoint port_rev[1] iff (active && converted[1]) {
      bins forward = {1'b0}; bins reversed = {1'b1};
    }
    port2_orientation: coverpoint port_rev[2] iff (active && converted[2]) {
      bins forward = {1'b0}; bins reversed = {1'b1};
    }
    port3_orientation: coverpoint port_rev[3] iff (active && converted[3]) {
      bins forward = {1'b0}; bins reversed = {1'b1};
    }
    port1_window: coverpoint rev_capture[1] iff (active) {bins taken = {1'b1};}
    port2_window: coverpoint rev_capture[2] iff (active) {bins taken = {1'b1};}
    port3_window: coverpoint rev_capture[3] iff (active) {bins taken = {1'b1};}
    port1_same_clock: coverpoint same_clock[1] iff (active) {bins next_window = {1'b1};}
    port2_same_clock: coverpoint same_clock[2] iff (active) {bins next_window = {1'b1};}
    port3_same_clock: coverpoint same_clock[3] iff (active) {bins next_window = {1'b1};}
    circ_drop: coverpoint err_set[9] iff (active) {bins set = {1'b1};}
    old_delay_drop: coverpoint err_set[10] iff (active) {bins set = {1'b1};}
    reversed_speed_drop: coverpoint speed_drop_rev iff (active) {bins dropped = {1'b1};}
    stale: coverpoint delay_stale iff (active) {
      bins set = (1'b0 => 1'b1); bins cleared = (1'b1 => 1'b0);
    }
    ring_commit: coverpoint ring_commit iff (active) {bins by_datagram = {1'b1};}
    circ_mark: coverpoint mark_orient iff (active && frame_end_good) {
      bins unmarked_forward = {2'b00}; bins unmarked_reversed = {2'b01};
      bins marked_forward = {2'b10}; bins marked_reversed = {2'b11};
    }
    ring_write_armed: coverpoint ring_write_dg iff (active && ring_write && meas_running) {
      bins host = {1'b0}; bins datagram = {1'b1};
    }
  endgroup

  // Speed pairs of every port conversion, sampled with the SPEED bit it set,
  // and the gigabit status bits as they are set
  covergroup cg_gbe with function sample (
      logic active,
      logic [MAX_PORTS-1:1] converted,
      logic speed0,
      logic [MAX_PORTS-1:1] speed,
      logic code_range,
      logic [MAX_PORTS-1:1] mismatch,
      logic [MAX_PORTS-1:0] changed,
      logic irq_speed
  );
    option.per_instance = 0;
    port1_pair: coverpoint {speed0, speed[1]} iff (active && converted[1]) {
      bins slow_slow = {2'b00}; bins slow_gbe = {2'b01}; bins gbe_slow = {2'b10};
      bins gbe_gbe = {2'b11};
    }
    port2_pair: coverpoint {speed0, speed[2]} iff (active && converted[2]) {
      bins slow_slow = {2'b00}; bins slow_gbe = {2'b01}; bins gbe_slow = {2'b10};
      bins gbe_gbe = {2'b11};
    }
    port3_pair: coverpoint {speed0, speed[3]} iff (active && converted[3]) {
      bins slow_slow = {2'b00}; bins slow_gbe = {2'b01}; bins gbe_slow = {2'b10};
      bins gbe_gbe = {2'b11};
    }
    port0_speed: coverpoint speed0 iff (active) {bins gbe = {1'b1};}
    port1_speed: coverpoint speed[1] iff (active) {bins gbe = {1'b1};}
    port2_speed: coverpoint speed[2] iff (active) {bins gbe = {1'b1};}
    port3_speed: coverpoint speed[3] iff (active) {bins gbe = {1'b1};}
    code_range: coverpoint code_range iff (active) {bins set = (1'b0 => 1'b1);}
    port1_mismatch: coverpoint mismatch[1] iff (active) {bins set = (1'b0 => 1'b1);}
    port2_mismatch: coverpoint mismatch[2] iff (active) {bins set = (1'b0 => 1'b1);}
    port3_mismatch: coverpoint mismatch[3] iff (active) {bins set = (1'b0 => 1'b1);}
    port0_changed: coverpoint changed[0] iff (active) {bins set = (1'b0 => 1'b1);}
    port1_changed: coverpoint changed[1] iff (active) {bins set = (1'b0 => 1'b1);}
    port2_changed: coverpoint changed[2] iff (active) {bins set = (1'b0 => 1'b1);}
    port3_changed: coverpoint changed[3] iff (active) {bins set = (1'b0 => 1'b1);}
    speed_irq: coverpoint irq_speed iff (active) {bins raised = {1'b1};}
  endgroup

  // PTP domain: the PTP_CTRL bits, trim writes by range, PTP time reads by
  // host and datagram, loads, steps and their strobe, the owner's decision
  // on each arm in its acting clock, modes and triggers, and STALE set by
  // each kind of step and cleared by an arm. All of them are sampled with
  // PTP_EN only.
  covergroup cg_ptp with function sample (
      logic active,
      logic [MAX_LATCH-1:0] latch_ptp,
      logic pair_dg,
      logic trim_write,
      logic [2:0] trim_range,
      logic time_read,
      logic frac_read,
      logic read_dg,
      logic ptp_load,
      logic ptp_step,
      logic [63:0] step_value,
      logic step_strobe,
      logic host_arm,
      logic datagram_arm,
      logic arm_accepted,
      logic arm_mode,
      logic capture,
      logic capture_edge,
      logic stale_set,
      step_kind_t stale_kind,
      logic stale_cleared
  );
    option.per_instance = 0;
    latch0_ptp: coverpoint latch_ptp[0] iff (active) {bins set = {1'b1};}
    latch1_ptp: coverpoint latch_ptp[1] iff (active) {bins set = {1'b1};}
    pair_dg: coverpoint pair_dg iff (active) {bins set = {1'b1};}
    trim: coverpoint trim_range iff (active && trim_write) {
      bins clamp_low = {3'd0}; bins negative = {3'd1}; bins zero = {3'd2};
      bins positive = {3'd3}; bins clamp_high = {3'd4};
    }
    time_read: coverpoint read_dg iff (active && time_read) {
      bins host = {1'b0}; bins datagram = {1'b1};
    }
    frac_read: coverpoint read_dg iff (active && frac_read) {
      bins host = {1'b0}; bins datagram = {1'b1};
    }
    load: coverpoint ptp_load iff (active) {bins requested = {1'b1};}
    step: coverpoint step_value[63] iff (active && ptp_step && step_value != '0) {
      bins positive = {1'b0}; bins negative = {1'b1};
    }
    step_landed: coverpoint step_strobe iff (active) {bins raised = {1'b1};}
    host_owner: coverpoint pair_dg iff (active && host_arm) {
      bins accepted = {1'b0}; bins ignored = {1'b1};
    }
    datagram_owner: coverpoint pair_dg iff (active && datagram_arm) {
      bins accepted = {1'b1}; bins dropped = {1'b0};
    }
    mode: coverpoint arm_mode iff (active && arm_accepted) {
      bins now = {1'b0}; bins sync0 = {1'b1};
    }
    trigger: coverpoint capture_edge iff (active && capture) {
      bins now = {1'b0}; bins sync0_edge = {1'b1};
    }
    stale_host_load: coverpoint stale_kind.host_load iff (active && stale_set) {bins set = {1'b1};}
    stale_host_step: coverpoint stale_kind.host_step iff (active && stale_set) {bins set = {1'b1};}
    stale_offset_step: coverpoint stale_kind.offset_step iff (active && stale_set) {
      bins set = {1'b1};
    }
    stale_ptp_load: coverpoint stale_kind.ptp_load iff (active && stale_set) {bins set = {1'b1};}
    stale_ptp_step: coverpoint stale_kind.ptp_step iff (active && stale_set) {bins set = {1'b1};}
    stale_arm: coverpoint stale_cleared iff (active) {bins cleared = {1'b1};}
  endgroup

  // Both domains on every LATCH slot at its landing, and STEPPED set by a
  // PTP step in a PTP timestamp
  covergroup cg_ptp_latch with function sample (
      logic active,
      logic [NUM_LATCH_SLOTS-1:0] landed,
      logic [NUM_LATCH_SLOTS-1:0] slot_domain,
      logic ptp_stepped
  );
    option.per_instance = 0;
    slot0_domain: coverpoint slot_domain[0] iff (active && landed[0]) {
      bins system = {1'b0}; bins ptp = {1'b1};
    }
    slot1_domain: coverpoint slot_domain[1] iff (active && landed[1]) {
      bins system = {1'b0}; bins ptp = {1'b1};
    }
    slot2_domain: coverpoint slot_domain[2] iff (active && landed[2]) {
      bins system = {1'b0}; bins ptp = {1'b1};
    }
    slot3_domain: coverpoint slot_domain[3] iff (active && landed[3]) {
      bins system = {1'b0}; bins ptp = {1'b1};
    }
    stepped: coverpoint ptp_stepped iff (active) {bins by_ptp_step = {1'b1};}
  endgroup

  // Mark the clock after a port conversion, when its SPEED bit reads
  logic [MAX_PORTS-1:1] port_converted;
  always_ff @(posedge i_clk) port_converted <= i_port_local;

  cg_sync      sync_points = new();
  cg_latch     latch_points = new();
  cg_monitor   monitor_points = new();
  cg_servo     servo_points = new();
  cg_dg_status dg_status_points = new();
  cg_dg_gbe    dg_gbe_points = new();
  cg_corner    corner_points = new();
  cg_irq       irq_points = new();
  cg_gbe       gbe_points = new();
  cg_ring      ring_points = new();
  cg_ptp       ptp_points = new();
  cg_ptp_latch ptp_latch_points = new();

  // Sample every group at each clock edge
  always @(posedge i_clk) begin
    sync_points.sample(i_rst_n, i_sync_mode, i_sync0_pulse, i_sync_div == 16'd1, i_sync1_pulse,
                       i_sync_start_late);
    latch_points.sample(i_rst_n, i_latch_landed, i_latch_cont);
    monitor_points.sample(i_rst_n, i_monitor_state, long_return);
    servo_points.sample(i_rst_n, i_servo_commit && !i_servo_move, i_servo_windup_new,
                        i_servo_commit, i_servo_slewed, i_servo_integrate, i_servo_hold);
    dg_status_points.sample(i_rst_n, i_dg_err_set[7:0]);
    dg_gbe_points.sample(i_rst_n, i_dg_err_set[8], i_dg_end_early, i_dg_frame_ok);
    corner_points.sample(i_rst_n, port_wrap, ref_read_write);
    irq_points.sample(i_rst_n, i_rst_n && PTP_EN, i_irq_event);
    gbe_points.sample(i_rst_n, port_converted, i_port_speed0, i_port_speed, i_code_range,
                      i_tag_mismatch, i_speed_changed, i_irq_event[IRQ_SPEED]);
    ring_points.sample(i_rst_n && i_ring_en, link_change, i_port_local, i_port_rev, i_rev_capture,
                       i_rev_same_clock, i_dg_err_set[10:9], i_speed_drop_rev, i_delay_stale,
                       i_ring_commit, i_dg_frame_end && i_dg_frame_ok,
                       {i_dg_frame_circ, i_rev_active != '0}, ring_write, i_reg_req.dg,
                       meas_running);
    ptp_points.sample(i_rst_n && PTP_EN, i_latch_ptp, i_pair_dg, trim_write, trim_range, time_read,
                      frac_read, i_reg_req.dg, ptp_load, ptp_step, i_reg_req.wdata, i_ptp_step,
                      host_arm, datagram_arm, arm_accepted, arm_mode, capture, capture_edge,
                      stale_set, strobe_kind, stale_cleared);
    ptp_latch_points.sample(i_rst_n && PTP_EN, i_latch_landed, i_latch_slot_domain,
                            (latch_landed_prev & i_latch_domain & i_latch_stepped) != '0);
  end

endmodule

// Attach the cover points to every instance of the top level
bind odc_top odc_cover #(
    .PTP_EN(PTP_EN)
) u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_irq_event       (irq_event),
    .i_ctrl            (ctrl),
    .i_dg_valid        (i_dg_valid),
    .i_dg_addr         (i_dg_addr),
    .i_dg_read         (i_dg_read),
    .i_dg_write        (i_dg_write),
    .i_dg_err_set      (u_dgram.err_set),
    .i_dg_end_early    (u_dgram.end_take && u_dgram.since_sof_r < u_dgram.SPACE_MIN),
    .i_dg_frame_ok     (i_dg_frame_ok),
    .i_port_local      (u_port_latch.port_local),
    .i_port_value      (u_port_latch.res_value),
    .i_port_t0         (u_port_latch.meas_t0),
    .i_sync_mode       (u_sync.act_mode_r),
    .i_sync_div        (u_sync.act_div_r),
    .i_sync0_pulse     (irq_event[IRQ_SYNC0]),
    .i_sync1_pulse     (irq_event[IRQ_SYNC1]),
    .i_sync_start_late (u_sync.start_late_r),
    .i_latch_landed    (u_latch.landed),
    .i_latch_cont      (u_latch.cont),
    .i_monitor_state   (u_monitor.state_r),
    .i_tdiff_valid     (tdiff_valid),
    .i_tdiff           (tdiff),
    .i_servo_commit    (u_servo.commit),
    .i_servo_move      (servo_cmd.move),
    .i_servo_windup_new(u_servo.windup_new_r),
    .i_servo_slewed    (u_servo.trim_nxt != u_servo.operand_r),
    .i_servo_integrate (u_servo.stage_r[2] && !u_servo.flush),
    .i_servo_hold      (u_servo.hold),
    .i_port_speed0     (u_port_latch.speed0),
    .i_port_speed      (u_port_latch.port_speed),
    .i_code_range      (u_port_latch.code_range),
    .i_tag_mismatch    (u_port_latch.port_mismatch),
    .i_speed_changed   (u_port_latch.speed_changed),
    .i_ring_en         (RING_EN),
    .i_num_ports       (3'(NUM_PORTS)),
    .i_link            (i_link),
    .i_dg_frame_end    (i_dg_frame_end),
    .i_dg_frame_circ   (i_dg_frame_circ),
    .i_rev_active      (u_port_latch.rev_active),
    .i_port_rev        (u_port_latch.port_rev),
    .i_rev_same_clock  (u_port_latch.rev_same_clock),
    .i_rev_capture     (u_port_latch.rev_capture),
    .i_delay_stale     (u_dgram.delay_stale),
    .i_ring_commit     (u_dgram.ring_commit),
    .i_speed_drop_rev  (u_dgram.speed_drop_rev),
    .i_reg_req         (u_port_latch.i_reg_req),
    .i_arm_start       (u_port_latch.o_arm_start),
    .i_latch_ptp       (latch_ptp),
    .i_pair_dg         (pair_dg),
    .i_ptp_step        (ptp_step),
    .i_latch_slot_domain(u_latch.slot_domain),
    .i_latch_domain    (u_latch.domain),
    .i_latch_stepped   (u_latch.stepped)
);
