// Otley-DC frame and datagram model

// Time of each clock edge, piecewise linear between anchors
class odc_frame_timeline;
  typedef struct {
    longint unsigned edge_num;
    logic [95:0]     value;
    logic [95:0]     increment;
  } anchor_t;

  anchor_t anchors[$];
  longint unsigned blur_from[$];
  longint unsigned blur_to[$];

  function new();
    anchors.delete();
    blur_from.delete();
    blur_to.delete();
  endfunction

  // Return the increment of one tick with a trim in 2^-32 ns
  static function logic [95:0] tick(int signed trim = 0);
    logic [95:0] inc;
    inc = {64'd1, NOMINAL_FRAC};
    inc = inc + {{64{trim[31]}}, trim};
    return inc;
  endfunction

  // Set the time of an edge and of the edges after it, dropping later anchors
  function void anchor(longint unsigned edge_num, logic [95:0] value, int signed trim = 0);
    anchor_t a;
    while (anchors.size() != 0 && anchors[$].edge_num >= edge_num) void'(anchors.pop_back());
    a.edge_num = edge_num;
    a.value = value;
    a.increment = tick(trim);
    anchors.push_back(a);
  endfunction

  // Add a step that lands at some edge of [first, last]; the time is not
  // known in between, and from edge last on it includes the step
  function void step(longint unsigned first, longint unsigned last, logic [63:0] delta_ns);
    logic [95:0] value;
    value = at(last) + {delta_ns, 32'h0};
    anchor(last, value);
    if (last > first) begin
      blur_from.push_back(first);
      blur_to.push_back(last - 1);
    end
  endfunction

  // Replace the time from an edge on, with the edges in [first, last) unknown
  function void load(longint unsigned first, longint unsigned last, logic [95:0] value_at_last);
    anchor(last, value_at_last);
    if (last > first) begin
      blur_from.push_back(first);
      blur_to.push_back(last - 1);
    end
  endfunction

  function bit known(longint unsigned edge_num);
    if (anchors.size() == 0 || edge_num < anchors[0].edge_num) return 1'b0;
    foreach (blur_from[i]) begin
      if (edge_num >= blur_from[i] && edge_num <= blur_to[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Return the time of an edge as 64-bit ns and 32-bit fraction
  function logic [95:0] at(longint unsigned edge_num);
    int i;
    if (anchors.size() == 0) return '0;
    i = anchors.size() - 1;
    while (i > 0 && anchors[i].edge_num > edge_num) i--;
    if (edge_num < anchors[i].edge_num) return '0;
    return anchors[i].value + 96'(edge_num - anchors[i].edge_num) * anchors[i].increment;
  endfunction

  // Return the raw timestamp {ns, frac[31:24]} of an edge; check known() first
  function ts_t raw(longint unsigned edge_num);
    logic [95:0] value;
    value = at(edge_num);
    return {value[95:32], value[31:24]};
  endfunction
endclass

// Results of a port conversion job
typedef struct {
  ts_t t_k;
  ts_t loop;
  bit  loop_flag;
  ts_t local_time;
} odc_port_result_t;

// Frame-side registers and their expected values
class odc_frame_model;
  // Build
  int          num_ports;
  bit          loop_diff_en;
  bit          gbe_en;
  bit          ring_en;
  logic [31:0] fwd_default;
  bit          reference;

  // PAIR_DG of the PTP domain, set by the environment: a byte at 0x444 is
  // then the frame's pair arm and not an ignored write
  bit          pair_dg;

  // Orientation, links and the stale delay
  odc_ring_model ring;

  // ID value of the build and the time two clocks after a byte strobe, when
  // a group read is on the register path, set by the environment
  logic [31:0] id_value;
  logic [95:0] time_on_path;
  bit          id_known;
  bit          time_on_path_known;

  // Values the model cannot decide, because a step may fall either side of
  // the clock that decides them; the registers that hold them are not compared
  bit          time_diff_open;
  bit          dg_status_open;
  bit          rx_invalid_open;
  bit          irq_open;

  // Margins, in clocks, within which a result may still be on its way
  localparam int JOB_MARGIN = SEQ_BUDGET + 6;
  localparam int PATH_MARGIN = 4;

  // Clocks after a sampling edge before which a job result cannot exist yet:
  // the compensated time (fifth result of the frame job), the last frame-job
  // result and the last result of a port conversion, each granted at the
  // earliest in the clock after the edge
  localparam int COMP_MIN = 6;
  localparam int FRAME_JOB_MIN = 8;
  localparam int PORT_CONV_MIN = 6;

  // Last clock after a port-0 start of frame in which a DELAY write may or may
  // not reach the frame job: its grant comes by clock E + 35
  localparam int DELAY_OPEN_LAST = 34;

  // DELAY values that one frame can take
  localparam int FORK_MAX = 8;
  typedef logic [7:0] fork_bytes_t[FORK_MAX];

  // Byte-interface spacing, in clocks
  localparam int SPACING_MIN = 42;

  // Clocks from a good frame end to the delivery of its difference
  localparam int TDIFF_DELIVERY = SEQ_BUDGET + 1;

  // Datagram engine registers
  logic            [         31:0] delay;
  logic            [         63:0] offset;
  logic            [         63:0] offset_in_force;
  logic            [         31:0] time_diff;
  logic            [         10:0] dg_status;
  logic            [         15:0] dg_ignored;

  // Port latch registers
  logic            [         31:0] fwd               [MAX_PORTS];
  logic            [         63:0] rx0;
  logic            [         31:0] rxk               [MAX_PORTS];
  logic            [          7:0] rx_frac           [MAX_PORTS];
  logic            [         31:0] loopk             [MAX_PORTS];
  bit                              rx_done;
  logic                            rx_invalid;
  bit                              rx_overrun;
  bit                              rx_arm_lost;
  logic            [          3:0] rx_valid;
  logic            [          3:1] rx_loop_range;
  bit                              meas_armed;
  bit                              host_pending;

  // Gigabit status and forwarding tags, with the tags of RFWDk in [13:8]
  logic            [         13:0] fwd_speed;
  bit                              rx_code_range;
  logic            [          3:0] rx_speed;
  logic            [          3:1] rx_rev;
  logic            [          3:1] rx_tag_mismatch;
  logic            [          3:0] rx_speed_changed;
  bit                              port_speed        [MAX_PORTS];
  bit                              port_speed_known  [MAX_PORTS];
  longint unsigned                 speed_event_edges [        $];
  int unsigned                     code_range_events;

  // Port-0 starts of frame seen by the datagram engine, newest last, and the
  // DELAY speed records with the clock of their write
  longint unsigned                 p0_edges          [        $];
  bit                              p0_speeds         [        $];
  longint unsigned                 delay_rec_edges   [        $];
  bit                              delay_rec_speeds  [        $];
  bit                              dg_frame_gbe;
  bit                              frame_gbe;
  int unsigned                     speed_drops;

  // Clock from which each 8-byte group is settled, by group index addr[11:3]
  longint unsigned                 settle            [      512];

  // Steps of the time base, each somewhere in [first, last]
  longint unsigned                 step_first        [        $];
  longint unsigned                 step_last         [        $];

  // Frame context of the datagram engine
  bit                              frame_seen;
  bit                              frame_open;
  longint unsigned                 frame_sof_edge;
  longint unsigned                 dg_sof_edge;
  bit                              frame_comp_valid;
  bit                              frame_armed;
  bit                              end_seen;
  longint unsigned                 last_end_edge;
  longint unsigned                 conv_busy_until;
  longint unsigned                 conv_maybe_until;
  ts_t                             frame_t0;
  ts_t                             frame_comp;
  ts_t                             frame_local;
  int unsigned                     frame_count;
  longint unsigned                 access_edge;

  // Datagram arms on their way to the port latches, each of which reaches
  // them two clocks after its byte, after a port-0 start of frame of that clock
  longint unsigned                 arm_edges         [        $];

  // DELAY commit of the last good frame end, with its register-path clock
  // and the value before it
  longint unsigned                 commit_delay_edge;
  logic            [         31:0] commit_delay_before;

  // Frame whose DELAY was written while its frame job could still wait for
  // the grant. It takes one of fork_size values, the first the one before the
  // writes. Every observation keeps the values it agrees with, and the model's
  // own registers hold those of value fork_pick.
  bit                              fork_on;
  int unsigned                     fork_frame;
  int                              fork_size;
  int                              fork_pick;
  logic            [ FORK_MAX-1:0] fork_live;
  logic            [         31:0] fork_delay        [ FORK_MAX];
  ts_t                             fork_comp         [ FORK_MAX];
  ts_t                             fork_diff         [ FORK_MAX];
  logic            [         63:0] fork_snap         [ FORK_MAX];
  bit                              snap_forked;

  // Where the frame's value still shows: its difference on the way, in
  // TIME_DIFF, and as the only possible cause of RANGE and of IRQ_DG_ERR
  bit                              fork_in_diff;
  bit                              fork_in_time_diff;
  bit                              fork_in_range;
  bit                              fork_in_irq;

  // Read bytes that depend on the value, one per value, by strobe clock
  fork_bytes_t                     fork_reads        [longint unsigned];
  int unsigned                     fork_read_id      [longint unsigned];

  // Frames decided for the value before the writes, for the last value, for
  // one in between, and frames whose value no observation decided
  int unsigned                     forks;
  int unsigned                     fork_old;
  int unsigned                     fork_new;
  int unsigned                     fork_between;
  int unsigned                     fork_undecided;

  // Difference waiting for its delivery clock
  bit                              diff_pending;
  longint unsigned                 diff_sof_edge;
  longint unsigned                 diff_deliver;
  ts_t                             diff_value;

  // Staged writes, reference bytes and read snapshot of the open frame
  logic            [          7:0] stage_delay       [        4];
  logic            [          3:0] stage_delay_mask;
  logic            [          7:0] stage_offset      [        8];
  logic            [          7:0] stage_offset_mask;
  logic            [          7:0] ref_bytes         [        8];
  logic            [          7:0] ref_mask;
  bit                              snap_valid;
  bit                              snap_known;
  logic            [         63:0] snap_open;
  logic            [         11:3] snap_group;
  logic            [         63:0] snap_data;

  // Port holding slots of the current frame, and the orientation of each
  bit                              hold_valid        [MAX_PORTS];
  ts_t                             hold_raw          [MAX_PORTS];
  logic            [          4:0] hold_code         [MAX_PORTS];
  bit                              hold_gbe          [MAX_PORTS];
  bit                              hold_rev          [MAX_PORTS];
  longint unsigned                 hold_edge         [MAX_PORTS];
  logic            [          3:1] frame_rev;

  // Window of each port since the last accepted port-0 start of frame: its
  // last start of frame, which a reversed port takes
  bit                              win_valid         [MAX_PORTS];
  ts_t                             win_raw           [MAX_PORTS];
  logic            [          4:0] win_code          [MAX_PORTS];
  bit                              win_gbe           [MAX_PORTS];
  longint unsigned                 win_edge          [MAX_PORTS];

  // LOOPk, LOOP_RANGE and TAG_MISMATCH of each port before its last conversion
  logic            [         31:0] conv_loop_before  [MAX_PORTS];
  bit                              conv_range_before [MAX_PORTS];
  bit                              conv_tag_before   [MAX_PORTS];

  // Last clock in which a port's capture may still wait for its grant: a
  // request follows the later of the capture and the frame job, and a port
  // job that ends within the budget is granted by 36 clocks after it
  localparam int SLOT_GRANT_LAST = SEQ_BUDGET - 5;
  longint unsigned                 port_busy_until   [MAX_PORTS];

  // Staged RING bytes of the open frame
  logic            [          7:0] stage_ring        [4];
  logic            [          3:0] stage_ring_mask;

  // Clock in which the register being valued is on the path, and the clock
  // in which the snapshot that served the last read byte was read
  longint unsigned                 value_edge;
  longint unsigned                 snap_edge;
  longint unsigned                 last_read_edge;

  // Running measurement; its step window opens at its port-0 start of frame
  // or at the window's start of frame of a reversed capture it keeps
  longint unsigned                 meas_sof_edge;
  longint unsigned                 meas_step_from;
  int unsigned                     meas_frame;
  logic            [MAX_PORTS-1:0] meas_need;
  longint unsigned                 meas_last_conv;

  // Offset steps requested, for the time line of the environment
  logic            [         63:0] step_request      [        $];
  longint unsigned                 step_request_edge [        $];

  // Sticky interrupt bits of the frame side: RX_DONE, TIME_DIFF, DG_ERR
  logic                            irq_rx_done;
  logic                            irq_tdiff;
  logic                            irq_dg_err;
  logic                            irq_speed;

  // Sticky bits are set in the model when their event is known, which can be
  // before the clock in which the block sets them. For each bit the model
  // keeps the earliest and the latest clock at whose end its last set can
  // land, so that a host clear in between is decided by the clock. A clear
  // inside a window leaves the bit either set or clear, and the next settled
  // host read of the register decides it.
  localparam logic [31:0] RX_STICKY = 32'h0FE0_001F;
  longint unsigned                 rx_set_from       [        32];
  longint unsigned                 rx_set_until      [        32];
  longint unsigned                 dg_set_from       [        11];
  longint unsigned                 dg_set_until      [        11];
  longint unsigned                 irq_set_from      [   NUM_IRQ];
  longint unsigned                 irq_set_until     [   NUM_IRQ];
  logic            [         31:0] rx_either;
  logic            [ NUM_IRQ-1:0] irq_either;
  longint unsigned                 conv_edge         [MAX_PORTS];
  longint unsigned                 meas_conv_until;

  // Last clocks in which an event that leaves DG_STATUS or the frame-side
  // interrupt bits open can still set a bit
  longint unsigned                 dg_open_until;
  longint unsigned                 irq_open_until;

  // Host clears that left a bit set because its set lands later, clears that
  // left a bit to a later read, and bits that such a read decided
  int unsigned                     clears_kept;
  int unsigned                     clears_open;
  int unsigned                     clears_decided;

  // Events seen
  int unsigned                     ring_commits;
  int unsigned                     diffs_applied;
  int unsigned                     measurements_done;

  function new(int num_ports = MAX_PORTS, bit loop_diff_en = 1'b1, bit gbe_en = 1'b1,
               bit ring_en = 1'b1, logic [31:0] fwd_default = 32'h0,
               logic [31:0] rfwd_default = 32'h0);
    this.num_ports = num_ports;
    this.loop_diff_en = loop_diff_en;
    this.gbe_en = gbe_en;
    this.ring_en = ring_en;
    this.fwd_default = fwd_default;
    ring = new(num_ports, ring_en, loop_diff_en, gbe_en, rfwd_default);
    reset();
  endfunction

  // Return to the state after reset
  function void reset();
    reference = 1'b0;
    pair_dg = 1'b0;
    id_value = '0;
    time_on_path = '0;
    id_known = 1'b0;
    time_on_path_known = 1'b0;
    time_diff_open = 1'b0;
    dg_status_open = 1'b0;
    rx_invalid_open = 1'b0;
    irq_open = 1'b0;
    delay = '0;
    offset = '0;
    offset_in_force = '0;
    time_diff = '0;
    dg_status = '0;
    dg_ignored = '0;
    foreach (fwd[k]) begin
      fwd[k] = fwd_built(k) ? fwd_default : 32'h0;
      rxk[k] = '0;
      rx_frac[k] = '0;
      loopk[k] = '0;
      hold_valid[k] = 1'b0;
      hold_raw[k] = '0;
      hold_code[k] = '0;
      hold_gbe[k] = 1'b0;
      hold_rev[k] = 1'b0;
      hold_edge[k] = 0;
      win_valid[k] = 1'b0;
      win_raw[k] = '0;
      win_code[k] = '0;
      win_gbe[k] = 1'b0;
      win_edge[k] = 0;
      port_busy_until[k] = 0;
      conv_loop_before[k] = '0;
      conv_range_before[k] = 1'b0;
      conv_tag_before[k] = 1'b0;
      port_speed[k] = 1'b0;
      port_speed_known[k] = 1'b0;
    end
    fwd_speed = '0;
    rx_code_range = 1'b0;
    rx_speed = '0;
    rx_rev = '0;
    frame_rev = '0;
    value_edge = 0;
    snap_edge = 0;
    last_read_edge = 0;
    ring.reset();
    rx_tag_mismatch = '0;
    rx_speed_changed = '0;
    speed_event_edges.delete();
    code_range_events = 0;
    p0_edges.delete();
    p0_speeds.delete();
    delay_rec_edges.delete();
    delay_rec_speeds.delete();
    dg_frame_gbe = 1'b0;
    frame_gbe = 1'b0;
    speed_drops = 0;
    irq_speed = 1'b0;
    rx0 = '0;
    rx_done = 1'b0;
    rx_invalid = 1'b0;
    rx_overrun = 1'b0;
    rx_arm_lost = 1'b0;
    rx_valid = '0;
    rx_loop_range = '0;
    meas_armed = 1'b0;
    host_pending = 1'b0;
    foreach (settle[g]) settle[g] = 0;
    step_first.delete();
    step_last.delete();
    frame_seen = 1'b0;
    frame_open = 1'b0;
    frame_sof_edge = 0;
    dg_sof_edge = 0;
    frame_comp_valid = 1'b0;
    frame_armed = 1'b0;
    end_seen = 1'b0;
    last_end_edge = 0;
    conv_busy_until = 0;
    conv_maybe_until = 0;
    frame_t0 = '0;
    frame_comp = '0;
    frame_local = '0;
    frame_count = 0;
    access_edge = 0;
    arm_edges.delete();
    diff_pending = 1'b0;
    diff_sof_edge = 0;
    diff_deliver = 0;
    diff_value = '0;
    commit_delay_edge = 0;
    commit_delay_before = '0;
    fork_on = 1'b0;
    fork_frame = 0;
    fork_size = 0;
    fork_pick = 0;
    fork_live = '0;
    fork_in_diff = 1'b0;
    fork_in_time_diff = 1'b0;
    fork_in_range = 1'b0;
    fork_in_irq = 1'b0;
    fork_reads.delete();
    fork_read_id.delete();
    forks = 0;
    fork_old = 0;
    fork_new = 0;
    fork_between = 0;
    fork_undecided = 0;
    clear_stage();
    meas_sof_edge = 0;
    meas_step_from = 0;
    meas_frame = 0;
    meas_need = '0;
    meas_last_conv = 0;
    step_request.delete();
    step_request_edge.delete();
    irq_rx_done = 1'b0;
    irq_tdiff = 1'b0;
    irq_dg_err = 1'b0;
    foreach (rx_set_from[i]) begin
      rx_set_from[i] = 0;
      rx_set_until[i] = 0;
    end
    foreach (dg_set_from[i]) begin
      dg_set_from[i] = 0;
      dg_set_until[i] = 0;
    end
    foreach (irq_set_from[i]) begin
      irq_set_from[i] = 0;
      irq_set_until[i] = 0;
    end
    foreach (conv_edge[k]) conv_edge[k] = 0;
    rx_either = '0;
    irq_either = '0;
    meas_conv_until = 0;
    dg_open_until = 0;
    irq_open_until = 0;
    clears_kept = 0;
    clears_open = 0;
    clears_decided = 0;
    ring_commits = 0;
    diffs_applied = 0;
    measurements_done = 0;
  endfunction

  // Set a DG_STATUS bit, which also raises the error interrupt. A bit set in
  // a known clock shows in the next one, and its interrupt event follows one
  // clock after the bit; otherwise both are open for a job margin. The bit is
  // set at the end of clock at_edge + delay, and IRQ_DG_ERR one clock later.
  function void dg_error(int bit_index, longint unsigned at_edge, bit exact = 1'b0,
                         int delay = 0);
    dg_status[bit_index] = 1'b1;
    irq_dg_err = 1'b1;
    if (bit_index == 6) fork_in_range = 1'b0;
    fork_in_irq = 1'b0;
    dg_set(bit_index, at_edge + delay, at_edge + delay);
    irq_set(IRQ_DG_ERR, at_edge + delay + 1, at_edge + delay + 1);
    unsettle(REG_DG_STATUS, at_edge + (exact ? 1 : JOB_MARGIN));
    unsettle(REG_IRQ_STATUS, at_edge + (exact ? 2 : JOB_MARGIN));
  endfunction

  // Sticky bits

  // Note a set of a sticky bit at the end of some clock in [first, last]; once
  // it lands the bit is set, whatever an earlier clear left
  function void rx_set(int index, longint unsigned first, longint unsigned last);
    if (first > rx_set_from[index]) rx_set_from[index] = first;
    if (last > rx_set_until[index]) rx_set_until[index] = last;
    rx_either[index] = 1'b0;
  endfunction

  function void dg_set(int index, longint unsigned first, longint unsigned last);
    if (first > dg_set_from[index]) dg_set_from[index] = first;
    if (last > dg_set_until[index]) dg_set_until[index] = last;
  endfunction

  function void irq_set(int index, longint unsigned first, longint unsigned last);
    if (first > irq_set_from[index]) irq_set_from[index] = first;
    if (last > irq_set_until[index]) irq_set_until[index] = last;
    irq_either[index] = 1'b0;
  endfunction

  // Outcome of a host clear on the path in clock c for a bit whose last set
  // lands in [first, last]: 0 clear, 1 set (an event in the clock of the
  // clear wins), 2 either
  static function int clear_outcome(longint unsigned first, longint unsigned last,
                                    longint unsigned c);
    if (last == 0 || last < c) return 0;
    if (first >= c) return 1;
    return 2;
  endfunction

  // W1C bits of RX_STATUS as one word, and a write of them under a mask
  function logic [31:0] rx_sticky();
    logic [31:0] value;
    value = '0;
    value[0] = rx_done;
    value[1] = rx_invalid;
    value[2] = rx_overrun;
    value[3] = rx_arm_lost;
    value[4] = rx_code_range;
    value[23:21] = rx_tag_mismatch;
    value[27:24] = rx_speed_changed;
    return value;
  endfunction

  function void rx_sticky_put(logic [31:0] value, logic [31:0] mask);
    if (mask[0]) rx_done = value[0];
    if (mask[1]) rx_invalid = value[1];
    if (mask[2]) rx_overrun = value[2];
    if (mask[3]) rx_arm_lost = value[3];
    if (mask[4]) rx_code_range = value[4];
    for (int k = 1; k < MAX_PORTS; k++) if (mask[20+k]) rx_tag_mismatch[k] = value[20+k];
    for (int p = 0; p < MAX_PORTS; p++) if (mask[24+p]) rx_speed_changed[p] = value[24+p];
  endfunction

  // Frame-side interrupt bits under a mask
  function void irq_put(logic [31:0] value, logic [31:0] mask);
    if (mask[IRQ_RX_DONE]) irq_rx_done = value[IRQ_RX_DONE];
    if (mask[IRQ_TIME_DIFF]) irq_tdiff = value[IRQ_TIME_DIFF];
    if (mask[IRQ_DG_ERR]) irq_dg_err = value[IRQ_DG_ERR];
    if (mask[IRQ_SPEED]) irq_speed = value[IRQ_SPEED];
  endfunction

  // A settled host read of RX_STATUS decides the bits that a clear left open
  function void rx_decide(logic [11:0] addr, longint unsigned at_edge, logic [31:0] seen);
    if (addr[11:2] != REG_RX_STATUS[11:2] || rx_either == '0) return;
    if (at_edge < settle[addr[11:3]] || rx_invalid_open) return;
    rx_sticky_put(seen, rx_either);
    clears_decided += $countones(rx_either);
    rx_either = '0;
  endfunction

  // Leave DG_STATUS or the frame-side interrupt bits open for an event that
  // may set a bit up to clock last
  function void open_dg_status(longint unsigned last);
    dg_status_open = 1'b1;
    if (last > dg_open_until) dg_open_until = last;
  endfunction

  function void open_irq(longint unsigned last);
    irq_open = 1'b1;
    if (last > irq_open_until) irq_open_until = last;
  endfunction

  // Deliver a waiting difference once its delivery clock has passed. A step
  // strobe from its start of frame up to the delivery clock drops it with STALE.
  function void resolve(longint unsigned at_edge);
    bit forked;
    bit range_before;
    bit irq_before;
    if (!diff_pending || at_edge <= diff_deliver) return;
    diff_pending = 1'b0;
    forked = fork_in_diff;
    fork_in_diff = 1'b0;
    if (step_within(diff_sof_edge, diff_deliver) != 0) begin
      dg_error(5, diff_deliver, 1'b1);
      return;
    end
    range_before = dg_status[6];
    irq_before = irq_dg_err;
    time_diff = saturate32(diff_value);
    time_diff_open = 1'b0;
    if (!fits32(diff_value)) dg_error(6, diff_deliver, 1'b1);
    irq_tdiff = 1'b1;
    irq_set(IRQ_TIME_DIFF, diff_deliver, diff_deliver);
    unsettle(REG_TIME_DIFF, diff_deliver + 1);
    unsettle(REG_IRQ_STATUS, diff_deliver + 1);
    diffs_applied++;

    // A forked difference decides TIME_DIFF, and RANGE and IRQ_DG_ERR where
    // the values disagree on the range and nothing else set the bit
    fork_in_time_diff = forked;
    if (forked && fork_range_split()) begin
      fork_in_range = !range_before;
      fork_in_irq = !irq_before;
      if (fork_in_range) dg_set(6, diff_deliver, diff_deliver);
      if (fork_in_irq) irq_set(IRQ_DG_ERR, diff_deliver + 1, diff_deliver + 1);
      unsettle(REG_DG_STATUS, diff_deliver + 1);
      unsettle(REG_IRQ_STATUS, diff_deliver + 2);
    end
  endfunction

  // Frame-side bits of IRQ_STATUS that the frame model itself keeps
  function logic [31:0] irq_bits_now();
    logic [31:0] value;
    value = '0;
    value[IRQ_RX_DONE] = irq_rx_done;
    value[IRQ_TIME_DIFF] = irq_tdiff;
    value[IRQ_DG_ERR] = irq_dg_err;
    value[IRQ_SPEED] = irq_speed;
    return value;
  endfunction

  // Frame-side bits of IRQ_STATUS, the others zero; IRQ_LINK is taken in
  // clock at_edge
  function logic [31:0] irq_bits(output bit known, input longint unsigned at_edge = 0);
    logic [31:0] value;
    known = !irq_open;
    value = '0;
    value[IRQ_RX_DONE] = irq_rx_done;
    value[IRQ_TIME_DIFF] = irq_tdiff;
    value[IRQ_DG_ERR] = irq_dg_err;
    value[IRQ_SPEED] = irq_speed;
    value[IRQ_LINK] = ring.irq_link_at(at_edge);
    return value;
  endfunction

  // DELAY forks

  // True while observations can still tell the frame's values apart
  function bit fork_open();
    return fork_on && $countones(fork_live) > 1;
  endfunction

  // True when the live values disagree on RANGE for the waiting difference
  function bit fork_range_split();
    bit seen_in;
    bit seen_out;
    seen_in  = 1'b0;
    seen_out = 1'b0;
    for (int i = 0; i < fork_size; i++) begin
      if (!fork_live[i]) continue;
      if (fits32(fork_diff[i])) seen_in = 1'b1;
      else seen_out = 1'b1;
    end
    return seen_in && seen_out;
  endfunction

  // Put the values of one DELAY into the model's registers
  function void fork_select(int index);
    fork_pick = index;
    if (frame_count == fork_frame) frame_comp = fork_comp[index];
    if (fork_in_diff) diff_value = fork_diff[index];
    if (fork_in_time_diff) time_diff = saturate32(fork_diff[index]);
    if (fork_in_range) dg_status[6] = !fits32(fork_diff[index]);
    if (fork_in_irq) irq_dg_err = !fits32(fork_diff[index]);
    if (snap_forked) snap_data = fork_snap[index];
  endfunction

  // Add a DELAY value that the current frame can take. The first write of a
  // frame opens its fork with the value before it.
  function void fork_add(logic [31:0] prior, logic [31:0] value);
    if (!fork_on || fork_frame != frame_count) begin
      fork_close();
      fork_on = 1'b1;
      fork_frame = frame_count;
      fork_size = 1;
      fork_live = 1;
      fork_delay[0] = prior;
      fork_comp[0] = frame_t0 - {40'b0, prior};
      fork_in_diff = 1'b0;
      fork_in_time_diff = 1'b0;
      fork_in_range = 1'b0;
      fork_in_irq = 1'b0;
      snap_forked = 1'b0;
      fork_select(0);
      forks++;
    end
    for (int i = 0; i < fork_size; i++) if (fork_delay[i] == value) return;
    if (fork_size == FORK_MAX) begin
      $error("frame model: more than %0d DELAY values for the frame of clock %0d", FORK_MAX,
             frame_sof_edge);
      return;
    end
    fork_delay[fork_size] = value;
    fork_comp[fork_size] = frame_t0 - {40'b0, value};
    fork_live[fork_size] = 1'b1;
    fork_size++;
  endfunction

  // Count the outcome of the fork. What it still leaves undecided is no
  // longer compared, as for any value the model cannot decide.
  function void fork_close();
    if (!fork_on) return;
    fork_on = 1'b0;
    if (fork_open()) begin
      fork_undecided++;
      for (int i = 0; i < fork_size; i++) begin
        if (!fork_live[i]) continue;
        if (fork_in_diff && fork_diff[i] != diff_value) time_diff_open = 1'b1;
        if (fork_in_time_diff && saturate32(fork_diff[i]) != time_diff) time_diff_open = 1'b1;
      end
      if (fork_in_range) open_dg_status(diff_deliver);
      if (fork_in_irq) open_irq(diff_deliver + 1);
      if (snap_forked) snap_known = 1'b0;
    end else if (fork_live[0]) begin
      fork_old++;
    end else if (fork_live[fork_size-1]) begin
      fork_new++;
    end else begin
      fork_between++;
    end
    fork_in_diff = 1'b0;
    fork_in_time_diff = 1'b0;
    fork_in_range = 1'b0;
    fork_in_irq = 1'b0;
    snap_forked = 1'b0;
  endfunction

  // Keep the values whose prediction agrees with what was seen, and return
  // the prediction to compare with. When none agrees, the values stay and the
  // prediction of the picked one fails the comparison.
  function logic [63:0] fork_agree(logic [63:0] predicted[FORK_MAX], logic [63:0] seen);
    logic [FORK_MAX-1:0] agree;
    agree = '0;
    for (int i = 0; i < fork_size; i++) if (fork_live[i] && predicted[i] === seen) agree[i] = 1'b1;
    if (agree == '0) return predicted[fork_pick];
    fork_live = agree;
    if (!agree[fork_pick]) begin
      for (int i = 0; i < fork_size; i++) begin
        if (agree[i]) begin
          fork_select(i);
          break;
        end
      end
    end
    return predicted[fork_pick];
  endfunction

  // Read byte of a strobe in clock strobe_edge, seen at the end of its
  // latency; returns the byte to compare with
  function logic [7:0] observe_byte(longint unsigned strobe_edge, logic [7:0] seen,
                                    logic [7:0] predicted);
    logic [63:0] wide[FORK_MAX];
    if (!fork_reads.exists(strobe_edge)) return predicted;
    if (!fork_on || fork_read_id[strobe_edge] != forks) begin
      $error("frame model: read byte of a DELAY fork that has closed");
    end else begin
      foreach (wide[i]) wide[i] = {56'h0, fork_reads[strobe_edge][i]};
      predicted = 8'(fork_agree(wide, {56'h0, seen}));
    end
    fork_reads.delete(strobe_edge);
    fork_read_id.delete(strobe_edge);
    return predicted;
  endfunction

  // Register read on the path in clock at_edge, checked against every value
  // of an open fork
  function logic [31:0] observe_reg(logic [11:0] addr, longint unsigned at_edge,
                                    logic [31:0] seen, output bit known);
    logic [63:0] wide[FORK_MAX];
    logic [31:0] value;
    int keep;
    rx_decide(addr, at_edge, seen);
    value = reg_value(addr, at_edge, known);
    if (!fork_open()) return value;
    keep = fork_pick;
    foreach (wide[i]) wide[i] = '0;
    for (int i = 0; i < fork_size; i++) begin
      if (!fork_live[i]) continue;
      fork_select(i);
      wide[i] = {32'h0, reg_value(addr, at_edge, known)};
    end
    fork_select(keep);
    if (!known) return value;
    return 32'(fork_agree(wide, {32'h0, seen}));
  endfunction

  // Frame-side IRQ_STATUS bits under a mask, checked in the same way
  function logic [31:0] observe_irq(logic [31:0] mask, logic [31:0] seen, output bit known,
                                    input longint unsigned at_edge = 0);
    logic [63:0] wide[FORK_MAX];
    logic [31:0] value;
    int keep;

    // A settled read decides the bits that a clear left open
    value = irq_bits(known, at_edge);
    if (known && at_edge >= settle[REG_IRQ_STATUS[11:3]] && (32'(irq_either) & mask) != '0) begin
      irq_put(seen, 32'(irq_either) & mask);
      clears_decided += $countones(32'(irq_either) & mask);
      irq_either &= ~NUM_IRQ'(mask);
    end
    value = irq_bits(known, at_edge) & mask;
    if ((32'(irq_either) & mask) != '0) known = 1'b0;
    if (!fork_open() || !known) return value;
    keep = fork_pick;
    foreach (wide[i]) wide[i] = '0;
    for (int i = 0; i < fork_size; i++) begin
      if (!fork_live[i]) continue;
      fork_select(i);
      wide[i] = {32'h0, irq_bits(known, at_edge) & mask};
    end
    fork_select(keep);
    return 32'(fork_agree(wide, {32'h0, seen & mask}));
  endfunction

  function void clear_stage();
    foreach (stage_delay[i]) stage_delay[i] = '0;
    foreach (stage_offset[i]) stage_offset[i] = '0;
    foreach (ref_bytes[i]) ref_bytes[i] = '0;
    foreach (stage_ring[i]) stage_ring[i] = '0;
    stage_ring_mask = '0;
    stage_delay_mask = '0;
    stage_offset_mask = '0;
    ref_mask = '0;
    snap_valid = 1'b0;
    snap_known = 1'b0;
    snap_open = '0;
    snap_group = '0;
    snap_data = '0;
    snap_forked = 1'b0;
  endfunction

  // Job arithmetic

  // Timestamp of an event from its raw time and phase code
  static function ts_t convert(ts_t raw, logic [3:0] code, int latency);
    ts_t sub;
    sub = ts_t'(latency * TICK_TS) + ts_t'(FINE_STEP_TS * int'(code)) + ts_t'(HALF_STEP_TS);
    return raw - sub;
  endfunction

  // Correction of a start of frame for its speed bit, in units of 2^-8 ns;
  // a gigabit code above 29 counts as 29 and a 100 Mb/s event ignores bit 4
  static function ts_t sof_correction(logic [4:0] code, bit gbe);
    int c;
    if (!gbe) return ts_t'(SOF_LATENCY * TICK_TS + FINE_STEP_TS * int'(code[3:0]) + HALF_STEP_TS);
    c = (int'(code) > GBE_CODE_MAX) ? GBE_CODE_MAX : int'(code);
    return ts_t'(SOF_LATENCY_GBE * TICK_TS + GBE_STEP_TS * c + GBE_HALF_STEP_TS);
  endfunction

  // Raw timestamp {ns, frac[31:24]} of a system time
  static function ts_t raw_of(logic [95:0] value);
    return {value[95:32], value[31:24]};
  endfunction

  // Frame job: frame time, compensated time and local time
  static function void frame_job(ts_t raw, logic [4:0] code, logic [31:0] delay_value,
                                 logic [63:0] offset_value, output ts_t t0, output ts_t comp,
                                 output ts_t local_time, input bit gbe = 1'b0);
    t0 = raw - sof_correction(code, gbe);
    comp = t0 - {40'b0, delay_value};
    local_time = t0 - {offset_value, 8'h00};
  endfunction

  // Time difference job against a written time in whole ns
  static function ts_t tdiff_job(ts_t comp, logic [63:0] written_ns, bit four_byte);
    ts_t full;
    logic [39:0] low;
    full = comp - {written_ns, 8'h80};
    if (!four_byte) return full;
    low = full[39:0];
    return {{32{low[39]}}, low};
  endfunction

  // True when a signed 72-bit value fits the signed 32-bit {ns[23:0], frac} range
  static function bit fits32(ts_t value);
    return (value[71:31] == '0) || (value[71:31] == '1);
  endfunction

  // Saturate a signed 72-bit value to the signed 32-bit range
  static function logic [31:0] saturate32(ts_t value);
    if (fits32(value)) return value[31:0];
    return value[71] ? 32'h8000_0000 : 32'h7FFF_FFFF;
  endfunction

  // Offset step: the new offset minus the old one
  static function logic [63:0] offset_step(logic [63:0] new_offset, logic [63:0] old_offset);
    ts_t diff;
    diff = {new_offset, 8'h00} - {old_offset, 8'h00};
    return diff[71:8];
  endfunction

  // Port conversion job and loop difference
  // A reversed capture forms its loop difference from port k to port 0
  static function odc_port_result_t port_job(ts_t raw, logic [4:0] code, ts_t t0,
                                             logic [31:0] fwd_value, logic [63:0] offset_value,
                                             bit gbe = 1'b0, bit rev = 1'b0);
    odc_port_result_t r;
    ts_t a;
    ts_t sub;
    ts_t tk_full;
    ts_t span;
    ts_t local_full;
    a = {32'b0, raw[39:0]};
    sub = sof_correction(code, gbe);
    tk_full = a - sub;
    r.t_k = {32'b0, tk_full[39:0]};
    span = rev ? {32'b0, t0[39:0]} - r.t_k : r.t_k - {32'b0, t0[39:0]};
    span = {32'b0, span[39:0]};
    r.loop = span - {40'b0, fwd_value};
    r.loop_flag = !fits32(r.loop);
    local_full = r.t_k - {offset_value, 8'h00};
    r.local_time = {32'b0, local_full[39:0]};
    return r;
  endfunction

  // Byte of the inserted compensated time, whole ns, little-endian
  static function logic [7:0] time_byte(ts_t comp, int index);
    logic [63:0] ns;
    ns = comp[71:8];
    return ns[8*index+:8];
  endfunction

  // Steps

  // Record a step strobe that lands somewhere in [first, last]
  function void step(longint unsigned first, longint unsigned last);
    step_first.push_back(first);
    step_last.push_back(last);
  endfunction

  // Whether a step strobe fell in [from, to]: 0 no, 1 yes, 2 not known
  function int step_within(longint unsigned from, longint unsigned to);
    int result;
    result = 0;
    foreach (step_first[i]) begin
      if (step_first[i] >= from && step_last[i] <= to) return 1;
      if (step_last[i] >= from && step_first[i] <= to) result = 2;
    end
    return result;
  endfunction

  // Mark a register group as changing until_edge an edge
  function void unsettle(logic [11:0] addr, longint unsigned until_edge);
    if (settle[addr[11:3]] < until_edge) settle[addr[11:3]] = until_edge;
  endfunction

  // Register values

  // Return the 8-byte group of an address; known is clear where the model
  // does not predict it
  function logic [63:0] group_value(logic [11:0] addr, output bit known);
    logic [11:0] base;
    base  = {addr[11:3], 3'b000};
    known = 1'b1;
    case (base)
      12'h000: begin
        known = id_known;
        return {30'h0, reference, 1'b0, id_value};
      end
      12'h028: begin
        known = time_on_path_known;
        return {32'h0, time_on_path[31:0]};
      end
      12'h048: begin
        known = !time_diff_open;
        return {time_diff, delay};
      end
      12'h050: return offset;
      12'h058: begin
        known = !dg_status_open;
        return {16'h0, dg_ignored, 15'h0, ring.stale_at(value_edge), 5'h0, dg_status};
      end
      12'h100: begin
        known = !rx_invalid_open;
        return {rx_status(), 30'h0, host_pending, meas_armed};
      end
      // The values of a measurement flagged INVALID are not specified
      12'h108: begin
        known = !rx_invalid;
        return rx0;
      end
      12'h110: begin
        known = !rx_invalid || num_ports < 2;
        return num_ports > 2 ? {rxk[2], rxk[1]} : (num_ports > 1 ? {32'h0, rxk[1]} : 64'h0);
      end
      12'h118: begin
        known = !rx_invalid;
        return {rx_frac_word(), num_ports > 3 ? rxk[3] : 32'h0};
      end
      12'h120: begin
        known = !rx_invalid || !loop_diff_en || num_ports < 2;
        return loop_diff_en ? {loopk[2], loopk[1]} : 64'h0;
      end
      12'h128: begin
        known = !rx_invalid || !loop_diff_en || num_ports < 4;
        return loop_diff_en ? {32'h0, loopk[3]} : 64'h0;
      end
      12'h130: return {fwd_word(2), fwd_word(1)};
      12'h138: return {fwd_speed_word(), fwd_word(3)};
      12'h140: return {ring.rfwd_word(2), ring.rfwd_word(1)};
      12'h148: return {ring.ring_word(value_edge), ring.rfwd_word(3)};
      12'h150: return {32'h0, ring.link_word(value_edge)};
      default: begin
        known = unmapped(base) && unmapped(base + 12'h4);
        return 64'h0;
      end
    endcase
  endfunction

  // Bytes of the addition that depend on the clock alone: DELAY_STALE, RING
  // and LINK. The environment takes them from the model when the byte
  // returns, so that a host write reported after the strobe still counts.
  static function bit ring_lazy(logic [11:0] addr);
    return addr == REG_DG_STATUS + 12'h2 || (addr >= REG_RING && addr < REG_LINK + 12'h4);
  endfunction

  function logic [7:0] ring_byte(logic [11:0] addr, longint unsigned clock);
    logic [31:0] word;
    if (addr == REG_DG_STATUS + 12'h2) return {7'h0, ring.stale_at(clock)};
    word = (addr < REG_LINK) ? ring.ring_word(clock) : ring.link_word(clock);
    return word[8*addr[1:0]+:8];
  endfunction

  // True for a word address that no register occupies
  static function bit unmapped(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word <= 12'h00C) return 1'b0;
    if (word >= 12'h020 && word <= 12'h028) return 1'b0;
    if (word >= 12'h030 && word <= 12'h040) return 1'b0;
    if (word >= 12'h048 && word <= 12'h090) return 1'b0;
    if (word >= 12'h100 && word <= 12'h128) return 1'b0;
    if (word >= 12'h130 && word <= 12'h150) return 1'b0;
    if (word >= 12'h200 && word <= 12'h204) return 1'b0;
    if (word >= 12'h208 && word <= 12'h234) return 1'b0;
    if (word >= 12'h300 && word <= 12'h304) return 1'b0;
    if (word >= 12'h310 && word <= 12'h330) return 1'b0;
    if (word >= 12'h400 && word <= 12'h410) return 1'b0;
    if (word >= 12'h418 && word <= 12'h424) return 1'b0;
    if (word >= 12'h440 && word <= 12'h458) return 1'b0;
    return 1'b1;
  endfunction

  function logic [31:0] rx_status();
    logic [31:0] value;
    value = '0;
    value[0] = rx_done;
    value[1] = rx_invalid;
    value[2] = rx_overrun;
    value[3] = rx_arm_lost;
    value[4] = rx_code_range;
    value[11:8] = rx_valid;
    value[15:13] = rx_loop_range;
    value[19:16] = rx_speed;
    value[23:21] = rx_tag_mismatch;
    value[27:24] = rx_speed_changed;
    value[31:29] = rx_rev & ring.rev_mask();
    return value;
  endfunction

  // FWDk of built ports only, zero without loop differences
  function bit fwd_built(int k);
    return loop_diff_en && k >= 1 && k < num_ports;
  endfunction

  function logic [31:0] fwd_word(int k);
    return fwd_built(k) ? fwd[k] : 32'h0;
  endfunction

  // FWD_SPEED as read: tags of built ports only, zero without loop differences
  function logic [31:0] fwd_speed_word();
    logic [31:0] value;
    value = '0;
    if (!loop_diff_en || !gbe_en) return value;
    for (int k = 1; k < MAX_PORTS; k++) begin
      if (k < num_ports) begin
        value[2*k-2+:2] = fwd_speed[2*k-2+:2];
        if (ring_en) value[8+2*k-2+:2] = fwd_speed[8+2*k-2+:2];
      end
    end
    return value;
  endfunction

  function logic [31:0] rx_frac_word();
    logic [31:0] value;
    value = '0;
    for (int k = 0; k < MAX_PORTS; k++) if (k < num_ports) value[8*k+:8] = rx_frac[k];
    return value;
  endfunction

  // Expected 32-bit register at an edge; known is clear while it may still change
  function logic [31:0] reg_value(logic [11:0] addr, longint unsigned at_edge, output bit known);
    logic [63:0] group;
    resolve(at_edge);
    value_edge = at_edge;
    group = group_value(addr, known);
    if (at_edge < settle[addr[11:3]]) known = 1'b0;
    if (addr[11:2] == REG_RX_STATUS[11:2] && rx_either != '0) known = 1'b0;
    return addr[2] ? group[63:32] : group[31:0];
  endfunction

  // Frame events

  // Speed and code checks of every start of frame on a built port, captured
  // or not. Both status bits read one two clocks after the sampling edge, and
  // the IRQ_SPEED event is in the clock after it.
  function void sof_speed(longint unsigned at_edge, int port, logic [4:0] code, bit gbe);
    if (!gbe_en) return;
    if (gbe && int'(code) > GBE_CODE_MAX) begin
      rx_code_range = 1'b1;
      rx_set(4, at_edge + 1, at_edge + 1);
      code_range_events++;
      unsettle(REG_RX_STATUS, at_edge + 2);
    end
    if (port_speed_known[port] && port_speed[port] != gbe) begin
      rx_speed_changed[port] = 1'b1;
      irq_speed = 1'b1;
      rx_set(24 + port, at_edge + 1, at_edge + 1);
      irq_set(IRQ_SPEED, at_edge + 1, at_edge + 1);
      speed_event_edges.push_back(at_edge + 1);
      unsettle(REG_RX_STATUS, at_edge + 2);
      unsettle(REG_IRQ_STATUS, at_edge + 2);
    end
    port_speed[port] = gbe;
    port_speed_known[port] = 1'b1;
  endfunction

  // Speed of the last port-0 start of frame before a clock, zero before any
  function bit p0_speed_before(longint unsigned at_edge);
    for (int i = p0_edges.size() - 1; i >= 0; i--) if (p0_edges[i] < at_edge) return p0_speeds[i];
    return 1'b0;
  endfunction

  // DELAY written on the register path in clock w: record the port-0 speed
  function void record_delay_speed(longint unsigned path_edge);
    if (!gbe_en) return;
    delay_rec_edges.push_back(path_edge);
    delay_rec_speeds.push_back(p0_speed_before(path_edge));
    while (delay_rec_edges.size() > 4) begin
      void'(delay_rec_edges.pop_front());
      void'(delay_rec_speeds.pop_front());
    end
  endfunction

  // DELAY speed record in force in a clock; valid is clear before the first write
  function bit delay_speed_at(longint unsigned at_edge, output bit valid);
    valid = 1'b0;
    for (int i = delay_rec_edges.size() - 1; i >= 0; i--) begin
      if (delay_rec_edges[i] < at_edge) begin
        valid = 1'b1;
        return delay_rec_speeds[i];
      end
    end
    return 1'b0;
  endfunction

  // Port-0 start of frame sampled at an edge; a frame end in the same clock
  // counts as the abort that the start of frame causes
  function void sof0(longint unsigned at_edge, ts_t raw, logic [4:0] code, bit gbe = 1'b0);
    if (!gbe_en) gbe = 1'b0;
    resolve(at_edge);
    sof_speed(at_edge, 0, code, gbe);
    p0_edges.push_back(at_edge);
    p0_speeds.push_back(gbe);
    while (p0_edges.size() > 4) begin
      void'(p0_edges.pop_front());
      void'(p0_speeds.pop_front());
    end
    dg_frame_gbe = gbe;
    if (end_seen && at_edge < last_end_edge + SPACING_MIN) begin
      dg_error(1, at_edge);
      diff_pending = 1'b0;
    end

    // A start of frame during the previous frame job: the datagram engine
    // opens a frame without a compensated time, the latches ignore it
    if (frame_seen && at_edge < frame_sof_edge + FRAME_JOB_MIN) begin
      dg_error(1, at_edge);
      rx_overrun = 1'b1;
      rx_set(2, at_edge, at_edge + JOB_MARGIN);
      unsettle(REG_RX_STATUS, at_edge + JOB_MARGIN);
      if (frame_open) dg_error(3, at_edge);
      frame_open = 1'b1;
      dg_sof_edge = at_edge;
      frame_comp_valid = 1'b0;
      clear_stage();
      return;
    end
    if (frame_seen && at_edge < frame_sof_edge + JOB_MARGIN)
      $error("frame model: start of frame %0d clocks after the previous one is not decided",
             at_edge - frame_sof_edge);

    // Close the running measurement with the ports that never came back, in
    // the clock after this start of frame or after a conversion still running
    if (meas_armed && meas_frame == frame_count)
      complete(at_edge, at_edge + 1,
               (meas_conv_until > at_edge + 1) ? meas_conv_until : at_edge + 1);

    // Abort the open frame
    if (frame_open) dg_error(3, at_edge);

    frame_seen = 1'b1;
    frame_open = 1'b1;
    frame_count++;
    frame_sof_edge = at_edge;
    dg_sof_edge = at_edge;
    frame_comp_valid = 1'b1;
    frame_armed = 1'b0;
    frame_gbe = gbe;
    frame_job(raw, code, delay, offset_in_force, frame_t0, frame_comp, frame_local, gbe);
    clear_stage();

    // A DELAY commit that a broken spacing puts on the path after this start
    // of frame reaches the frame job or not
    if (commit_delay_edge > at_edge && commit_delay_before != delay)
      fork_add(commit_delay_before, delay);
    foreach (hold_valid[k]) begin
      hold_valid[k] = 1'b0;
      hold_rev[k] = 1'b0;
    end

    // Put the orientation in force; a reversed port takes the last start of
    // frame of its window, unless its slot may still wait for a grant
    frame_rev = ring.accept_sof0(at_edge);
    for (int k = 1; k < MAX_PORTS; k++) begin
      if (k >= num_ports || !frame_rev[k] || !win_valid[k]) continue;
      if (at_edge <= port_busy_until[k])
        $error("frame model: reversed capture of port %0d while its slot may wait for a grant", k);
      hold_valid[k] = 1'b1;
      hold_raw[k] = win_raw[k];
      hold_code[k] = win_code[k];
      hold_gbe[k] = win_gbe[k];
      hold_rev[k] = 1'b1;
      hold_edge[k] = win_edge[k];
      ring.reversed_captures++;
    end
    foreach (win_valid[k]) win_valid[k] = 1'b0;

    // Start a pending host arm on this frame, unless conversions of the
    // previous measurement still run
    if (host_pending) begin
      if (at_edge >= conv_busy_until && at_edge < conv_maybe_until)
        $error("frame model: host arm at a start of frame near the end of a conversion");
      if (at_edge >= conv_busy_until) begin
        host_pending = 1'b0;
        start_measurement(at_edge);
      end
    end
  endfunction

  // Start of frame on a downstream port
  function void sofk(longint unsigned at_edge, int port, ts_t raw, logic [4:0] code,
                     bit gbe = 1'b0);
    if (port < 1 || port >= num_ports) return;
    if (!gbe_en) gbe = 1'b0;
    sof_speed(at_edge, port, code, gbe);
    ring.port_sof(at_edge, port, gbe);

    // Every port keeps its window; a reversed port captures from it only
    win_valid[port] = 1'b1;
    win_raw[port] = raw;
    win_code[port] = code;
    win_gbe[port] = gbe;
    win_edge[port] = at_edge;
    if (frame_rev[port]) return;
    if (!frame_seen || at_edge == frame_sof_edge || hold_valid[port]) return;
    hold_valid[port] = 1'b1;
    hold_raw[port]   = raw;
    hold_code[port]  = code;
    hold_gbe[port]   = gbe;
    if (meas_armed && meas_frame == frame_count && meas_need[port]) convert_port(at_edge, port);
  endfunction

  // Start a measurement on the current frame
  function void start_measurement(longint unsigned at_edge);
    frame_armed = 1'b1;
    meas_armed = 1'b1;
    meas_frame = frame_count;
    meas_sof_edge = frame_sof_edge;
    meas_step_from = frame_sof_edge;
    rx_done = 1'b0;
    rx_invalid = 1'b0;
    rx_valid = '0;
    rx_loop_range = '0;
    rx_speed = '0;
    rx_rev = '0;
    rx_invalid_open = 1'b0;
    for (int i = 0; i < 2; i++) begin
      rx_set_from[i] = 0;
      rx_set_until[i] = 0;
      rx_either[i] = 1'b0;
    end
    meas_conv_until = 0;
    ring.arm(at_edge);
    rx0 = frame_local[71:8];
    rx_frac[0] = frame_local[7:0];
    rx_valid[0] = 1'b1;
    rx_speed[0] = frame_gbe;
    meas_last_conv = (at_edge > frame_sof_edge) ? at_edge : frame_sof_edge;
    meas_need = '0;
    for (int k = 1; k < MAX_PORTS; k++) if (k < num_ports) meas_need[k] = 1'b1;
    unsettle(REG_RX_ARM, at_edge + JOB_MARGIN);
    unsettle(REG_RX0_LO, at_edge + JOB_MARGIN);
    unsettle(REG_RX_FRAC, at_edge + JOB_MARGIN);
    for (int k = 1; k < MAX_PORTS; k++) begin
      if (meas_need[k] && hold_valid[k]) convert_port(at_edge, k);
    end

    // With port 0 alone, RX0 is written two clocks after an arm that finds it
    // converted, or after the frame job
    if (meas_need == '0) begin
      if (at_edge >= frame_sof_edge + SEQ_BUDGET + 2) complete(at_edge, at_edge + 2, at_edge + 2);
      else
        complete(at_edge, at_edge + 2 < frame_sof_edge + FRAME_JOB_MIN ?
                 at_edge + 2 : frame_sof_edge + FRAME_JOB_MIN,
                 at_edge + 2 > frame_sof_edge + JOB_MARGIN ?
                 at_edge + 2 : frame_sof_edge + JOB_MARGIN);
    end
  endfunction

  // Convert a held capture of the running measurement
  function void convert_port(longint unsigned at_edge, int port);
    odc_port_result_t r;
    logic [11:0] rx_addr;
    logic [11:0] loop_addr;
    logic [1:0] tag;
    r = port_job(hold_raw[port], hold_code[port], frame_t0,
                 hold_rev[port] ? ring.rfwd[port] : fwd[port], offset_in_force, hold_gbe[port],
                 hold_rev[port]);
    tag = hold_rev[port] ? fwd_speed[8+2*port-2+:2] : fwd_speed[2*port-2+:2];
    conv_loop_before[port] = loopk[port];
    conv_range_before[port] = rx_loop_range[port];
    conv_tag_before[port] = rx_tag_mismatch[port];
    rxk[port] = r.local_time[39:8];
    rx_frac[port] = r.local_time[7:0];
    rx_valid[port] = 1'b1;
    rx_speed[port] = hold_gbe[port];
    rx_rev[port] = hold_rev[port];
    if (hold_rev[port] && hold_edge[port] < meas_step_from) meas_step_from = hold_edge[port];
    port_busy_until[port] = ((at_edge > meas_sof_edge + SEQ_BUDGET) ? at_edge :
                             meas_sof_edge + SEQ_BUDGET) + SLOT_GRANT_LAST;

    // A forwarding tag of other speeds keeps LOOPk and flags the port
    conv_edge[port] = at_edge;
    if (loop_diff_en && tag != {hold_gbe[port], frame_gbe}) begin
      rx_tag_mismatch[port] = 1'b1;
      rx_set(20 + port, at_edge + PORT_CONV_MIN, at_edge + JOB_MARGIN);
    end else if (loop_diff_en) begin
      loopk[port] = saturate32(r.loop);
      rx_loop_range[port] = r.loop_flag;
    end
    if (at_edge + JOB_MARGIN > meas_conv_until) meas_conv_until = at_edge + JOB_MARGIN;
    meas_need[port] = 1'b0;
    if (at_edge > meas_last_conv) meas_last_conv = at_edge;
    if (at_edge + PORT_CONV_MIN > conv_busy_until) conv_busy_until = at_edge + PORT_CONV_MIN;
    if (at_edge + SEQ_BUDGET + 2 > conv_maybe_until) conv_maybe_until = at_edge + SEQ_BUDGET + 2;
    rx_addr   = REG_RX1 + 12'(4 * (port - 1));
    loop_addr = REG_LOOP1 + 12'(4 * (port - 1));
    unsettle(rx_addr, at_edge + JOB_MARGIN);
    unsettle(loop_addr, at_edge + JOB_MARGIN);
    unsettle(REG_RX_FRAC, at_edge + JOB_MARGIN);
    unsettle(REG_RX_STATUS, at_edge + JOB_MARGIN);
    if (meas_need == '0) complete(at_edge, at_edge + PORT_CONV_MIN, at_edge + JOB_MARGIN);
  endfunction

  // Form the loop difference of the last conversion of a port again with the
  // constant and tag of its grant clock, for a test that knows that clock.
  // Call it before the next accepted port-0 start of frame.
  function void regrant(int port, logic [31:0] constant, logic [1:0] tag);
    odc_port_result_t r;
    if (!loop_diff_en) return;
    r = port_job(hold_raw[port], hold_code[port], frame_t0, constant, offset_in_force,
                 hold_gbe[port], hold_rev[port]);
    loopk[port] = conv_loop_before[port];
    rx_loop_range[port] = conv_range_before[port];
    rx_tag_mismatch[port] = conv_tag_before[port];
    if (tag != {hold_gbe[port], frame_gbe}) begin
      rx_tag_mismatch[port] = 1'b1;
      rx_set(20 + port, conv_edge[port] + PORT_CONV_MIN, conv_edge[port] + JOB_MARGIN);
    end else begin
      loopk[port] = saturate32(r.loop);
      rx_loop_range[port] = r.loop_flag;
    end
  endfunction

  // Finish the running measurement, whose completion clock lies in
  // [first, last]. DONE and INVALID are set at the end of the clock before
  // it, and the IRQ_RX_DONE event pulses in it.
  function void complete(longint unsigned at_edge, longint unsigned first, longint unsigned last);
    int stepped;
    stepped = step_within(meas_step_from, meas_last_conv + JOB_MARGIN);
    if (stepped == 1 && step_within(meas_step_from, meas_last_conv) == 0) stepped = 2;
    meas_armed = 1'b0;
    meas_need = '0;
    rx_done = 1'b1;
    rx_invalid = (stepped == 1);
    rx_invalid_open = (stepped == 2);
    rx_set(0, first - 1, last - 1);
    if (stepped != 0) rx_set(1, first - 1, last - 1);
    irq_rx_done = 1'b1;
    irq_set(IRQ_RX_DONE, first, last);
    unsettle(REG_IRQ_STATUS, at_edge + JOB_MARGIN);
    measurements_done++;
    unsettle(REG_RX_STATUS, at_edge + JOB_MARGIN);
  endfunction

  // Host arm, pending until_edge the next port-0 start of frame
  function void host_arm(longint unsigned at_edge);
    host_pending = 1'b1;
    unsettle(REG_RX_ARM, at_edge + PATH_MARGIN);
  endfunction

  // Byte strobe; returns the expected read byte, with predicted clear where
  // the model does not know it
  function logic [7:0] byte_strobe(longint unsigned at_edge, logic [11:0] addr, bit rd, bit wr,
                                   logic [7:0] wdata, output bit predicted);
    logic [7:0] rdata;
    predicted = rd;
    rdata = 8'h00;
    last_read_edge = 0;
    resolve(at_edge + 2);
    advance(at_edge);
    if (!frame_open) return rdata;
    if (at_edge < dg_sof_edge + SPACING_MIN) dg_error(1, at_edge);

    // Read from the frame time or the group snapshot; a system-time byte is
    // taken three clocks after its strobe
    if (rd) begin
      if (addr >= REG_SYSTIME_LO && addr < REG_SYSTIME_LO + 8) begin
        if (!frame_comp_valid || at_edge + 3 < dg_sof_edge + COMP_MIN) begin
          dg_error(0, at_edge, 1'b0, 3);
        end else if (at_edge + 3 < dg_sof_edge + SEQ_BUDGET + 2) begin
          predicted = 1'b0;
          open_dg_status(at_edge + 3);
          open_irq(at_edge + 4);
        end else begin
          rdata = time_byte(frame_comp, int'(addr[2:0]));
          if (fork_open() && fork_frame == frame_count) begin
            fork_read_id[at_edge] = forks;
            for (int i = 0; i < FORK_MAX; i++)
              fork_reads[at_edge][i] = time_byte(fork_comp[i], int'(addr[2:0]));
          end
        end
      end else begin
        if (!snap_valid || snap_group != addr[11:3]) begin
          access_edge = at_edge;
          snap_valid = 1'b1;
          snap_group = addr[11:3];
          value_edge = at_edge + 2;
          snap_edge  = at_edge + 2;
          snap_data  = group_value(addr, snap_known);
          if (at_edge + 2 < settle[addr[11:3]]) snap_known = 1'b0;

          // Leave the RX_STATUS bits that a clear left open unpredicted
          snap_open = (addr[11:3] == REG_RX_STATUS[11:3]) ? {rx_either, 32'h0} : 64'h0;

          // Leave the port-latch groups open while an earlier arm is still
          // on its way, because the group is read after that arm lands
          if (arm_edges.size() != 0 && addr >= REG_RX_ARM && addr < REG_FWD1) snap_known = 1'b0;

          // Snapshot the group once for each DELAY of an open fork
          snap_forked = 1'b0;
          if (fork_open()) begin
            int keep;
            bit group_known;
            bit differ;
            keep = fork_pick;
            foreach (fork_snap[i]) fork_snap[i] = '0;
            for (int i = 0; i < fork_size; i++) begin
              if (!fork_live[i]) continue;
              fork_select(i);
              fork_snap[i] = group_value(addr, group_known);
            end
            fork_select(keep);
            differ = 1'b0;
            for (int i = 0; i < fork_size; i++)
              if (fork_live[i] && fork_snap[i] !== snap_data) differ = 1'b1;
            snap_forked = differ;
          end
        end
        rdata = snap_data[8*addr[2:0]+:8];
        predicted = snap_known && snap_open[8*addr[2:0]+:8] == '0;
        last_read_edge = snap_edge;
        if (snap_forked && snap_known) begin
          fork_read_id[at_edge] = forks;
          for (int i = 0; i < FORK_MAX; i++) fork_reads[at_edge][i] = fork_snap[i][8*addr[2:0]+:8];
        end
      end
    end

    // Collect writes
    if (wr) begin
      if (addr >= REG_SYSTIME_LO && addr < REG_SYSTIME_LO + 8) begin
        ref_bytes[addr[2:0]] = wdata;
        ref_mask[addr[2:0]]  = 1'b1;
      end else if (addr >= REG_DELAY && addr < REG_DELAY + 4) begin
        stage_delay[addr[1:0]] = wdata;
        stage_delay_mask[addr[1:0]] = 1'b1;
      end else if (addr >= REG_OFFSET_LO && addr < REG_OFFSET_LO + 8) begin
        stage_offset[addr[2:0]] = wdata;
        stage_offset_mask[addr[2:0]] = 1'b1;
      end else if (addr >= REG_RX_ARM && addr < REG_RX_ARM + 4) begin
        access_edge = at_edge;
        arm_edges.push_back(at_edge + 2);
      end else if (ring_en && addr >= REG_RING && addr < REG_RING + 4) begin
        stage_ring[addr[1:0]] = wdata;
        stage_ring_mask[addr[1:0]] = 1'b1;
      end else if (!(pair_dg && addr == REG_PAIR_ARM)) begin
        if (dg_ignored != 16'hFFFF) dg_ignored++;
        dg_error(7, at_edge);
      end
    end
    return rdata;
  endfunction

  // Deliver the datagram arms whose clock has come, after the start of frame
  // sampled at that edge and before its byte
  function void advance(longint unsigned at_edge);
    while (arm_edges.size() != 0 && at_edge >= arm_edges[0]) dg_arm(arm_edges.pop_front());
  endfunction

  // Datagram arm of the current frame
  // A further arm of an armed frame has no effect, and an arm while the
  // measurement of an earlier frame still converts is lost; neither touches a
  // pending host arm
  function void dg_arm(longint unsigned at_edge);
    unsettle(REG_RX_ARM, at_edge + PATH_MARGIN);
    if (frame_armed) return;
    if (at_edge < conv_busy_until) begin
      rx_arm_lost = 1'b1;
      rx_set(3, at_edge, at_edge);
      unsettle(REG_RX_STATUS, at_edge + PATH_MARGIN);
      return;
    end
    if (at_edge < conv_maybe_until)
      $error("frame model: datagram arm near the end of a conversion is not decided");
    host_pending = 1'b0;
    start_measurement(at_edge);
  endfunction

  // Frame end with its status and circulating mark
  function void frame_end(longint unsigned at_edge, bit ok, bit circ = 1'b0);
    bit has_diff;
    bit four_byte;
    longint unsigned commit_edge;
    bit speed_drop;
    bit circ_drop;
    bit old_drop;
    bit record_valid;
    bit record_speed;
    resolve(at_edge);
    if (!frame_open) return;
    frame_open = 1'b0;

    // The spacing rule holds for good frame ends only
    if (ok && at_edge < dg_sof_edge + SPACING_MIN) dg_error(1, at_edge);
    end_seen = 1'b1;
    last_end_edge = at_edge;
    if (!ok) begin
      dg_error(2, at_edge);
      clear_stage();
      return;
    end

    // Decide the reference write
    has_diff  = 1'b0;
    four_byte = 1'b0;
    if (ref_mask == 8'h0F) begin
      has_diff  = 1'b1;
      four_byte = 1'b1;
    end else if (ref_mask == 8'hFF) begin
      has_diff = 1'b1;
    end else if (ref_mask != 8'h00) begin
      dg_error(4, at_edge);
    end
    // Drop a difference measured at the other port-0 speed than DELAY
    speed_drop = 1'b0;
    record_speed = delay_speed_at(at_edge, record_valid);
    if (has_diff && record_valid && record_speed != dg_frame_gbe) speed_drop = 1'b1;

    // A reversed port at another speed than recorded, a circulating mark
    // against the orientation and a stale DELAY drop it too, each with its bit
    circ_drop = 1'b0;
    old_drop = 1'b0;
    if (has_diff) begin
      ring.note_decision(at_edge);
      if (ring.reversed_speed_drop(at_edge)) speed_drop = 1'b1;
      circ_drop = ring.circ_mismatch(at_edge, circ);
      old_drop  = ring.stale_at(at_edge);
    end
    if (speed_drop) begin
      speed_drops++;
      dg_error(8, at_edge, 1'b1);
    end
    if (circ_drop) begin
      ring.circ_drops++;
      dg_error(9, at_edge, 1'b1);
    end
    if (old_drop) begin
      ring.old_delay_drops++;
      dg_error(10, at_edge, 1'b1);
    end
    if (has_diff) begin
      logic [63:0] written;
      for (int i = 0; i < 8; i++) written[8*i+:8] = ref_bytes[i];
      if (four_byte) written[63:32] = '0;

      // Drops decided at the frame end request no job, and of a step, a
      // missing compensated time and an undelivered difference only the first
      // sets its bit; a step strobe after the end drops the difference in its
      // delivery clock
      if (step_within(dg_sof_edge, at_edge) != 0) begin
        dg_error(5, at_edge, 1'b1);
      end else if (!frame_comp_valid || at_edge + 1 < dg_sof_edge + COMP_MIN) begin
        dg_error(0, at_edge);
      end else if (at_edge + 1 < dg_sof_edge + SEQ_BUDGET + 2) begin
        time_diff_open = 1'b1;
        open_dg_status(at_edge + TDIFF_DELIVERY);
        open_irq(at_edge + TDIFF_DELIVERY + 1);
      end else if (diff_pending) begin
        dg_error(1, at_edge);
      end else if (!speed_drop && !circ_drop && !old_drop) begin
        diff_pending = 1'b1;
        diff_sof_edge = dg_sof_edge;
        diff_deliver = at_edge + TDIFF_DELIVERY;
        diff_value = tdiff_job(frame_comp, written, four_byte);
        if (fork_open() && fork_frame == frame_count) begin
          fork_in_diff = 1'b1;
          for (int i = 0; i < fork_size; i++)
            fork_diff[i] = tdiff_job(fork_comp[i], written, four_byte);
        end
      end
    end

    // Commit the staged delay and offset bytes
    if (stage_delay_mask != '0) begin
      commit_delay_before = delay;
      commit_delay_edge = (access_edge == at_edge) ? at_edge + 3 : at_edge + 2;
      for (int i = 0; i < 4; i++) if (stage_delay_mask[i]) delay[8*i+:8] = stage_delay[i];
      unsettle(REG_DELAY, at_edge + PATH_MARGIN);
      record_delay_speed(access_edge == at_edge ? at_edge + 3 : at_edge + 2);
      ring.delay_write(access_edge == at_edge ? at_edge + 3 : at_edge + 2, 1'b1, dg_sof_edge);
    end
    if (stage_offset_mask != '0) begin
      for (int i = 0; i < 8; i++) if (stage_offset_mask[i]) offset[8*i+:8] = stage_offset[i];
      unsettle(REG_OFFSET_LO, at_edge + PATH_MARGIN);

      // The OFFSET commit is on the path two clocks after the frame end, one
      // more after a DELAY commit and one more when a byte of this clock made
      // an access
      commit_edge = at_edge + 2;
      if (stage_delay_mask != '0) commit_edge++;
      if (access_edge == at_edge) commit_edge++;
      apply_offset(commit_edge);
    end

    // The RING commit follows the others on the path
    if (stage_ring_mask != '0) begin
      commit_edge = at_edge + 2;
      if (stage_delay_mask != '0) commit_edge++;
      if (stage_offset_mask != '0) commit_edge++;
      if (access_edge == at_edge) commit_edge++;
      ring.write_ring(commit_edge, stage_ring[0], stage_ring_mask[0]);
      ring_commits++;
    end
    clear_stage();
  endfunction

  // OFFSET written on the path in clock path_edge: the offset in force
  // follows at once, and the time steps by the change in clock path_edge + 3
  function void apply_offset(longint unsigned path_edge);
    logic [63:0] delta;
    delta = offset_step(offset, offset_in_force);
    offset_in_force = offset;
    if (delta != '0) begin
      step_request.push_back(delta);
      step_request_edge.push_back(path_edge + 3);
    end
  endfunction

  // Host writes that reach the unit at an edge
  // The frame job of a start of frame at edge E takes a DELAY write on the
  // path up to clock E, and one in E + 1 to E + 34 or not
  function void host_write_delay(longint unsigned at_edge, logic [31:0] value);
    logic [31:0] old_delay;
    old_delay = delay;
    record_delay_speed(at_edge);
    ring.delay_write(at_edge, 1'b0);
    delay = value;
    unsettle(REG_DELAY, at_edge + 1);
    if (!frame_seen) return;
    if (at_edge == frame_sof_edge) frame_comp = frame_t0 - {40'b0, delay};
    if (at_edge > frame_sof_edge && at_edge <= frame_sof_edge + DELAY_OPEN_LAST &&
        value != old_delay) begin
      resolve(at_edge);
      fork_add(old_delay, value);
    end
  endfunction

  function void host_write_offset(longint unsigned at_edge, logic [63:0] value);
    offset = value;
    unsettle(REG_OFFSET_LO, at_edge + 1);
    apply_offset(at_edge);
  endfunction

  function void host_write_fwd(longint unsigned at_edge, int port, logic [31:0] value);
    if (fwd_built(port)) fwd[port] = value;
    unsettle(REG_FWD1, at_edge + 1);
    unsettle(REG_FWD3, at_edge + 1);
  endfunction

  function void host_write_fwd_speed(longint unsigned at_edge, logic [31:0] value);
    if (loop_diff_en && gbe_en) begin
      for (int k = 1; k < MAX_PORTS; k++) begin
        if (k < num_ports) begin
          fwd_speed[2*k-2+:2] = value[2*k-2+:2];
          if (ring_en) fwd_speed[8+2*k-2+:2] = value[8+2*k-2+:2];
        end
      end
    end
    unsettle(REG_FWD_SPEED, at_edge + 1);
  endfunction

  function void host_write_rfwd(longint unsigned at_edge, int port, logic [31:0] value);
    ring.write_rfwd(port, value, 4'hF);
    unsettle(REG_RFWD1, at_edge + 1);
    unsettle(REG_RFWD3, at_edge + 1);
  endfunction

  // Host clears on the register path in clock at_edge. A bit whose set lands
  // in that clock or later stays set.
  function void host_clear_dg_status(longint unsigned at_edge, logic [10:0] mask);
    resolve(at_edge);
    for (int i = 0; i < 11; i++) begin
      if (!mask[i]) continue;
      case (clear_outcome(dg_set_from[i], dg_set_until[i], at_edge))
        0: begin
          dg_status[i] = 1'b0;
          if (i == 6) fork_in_range = 1'b0;
        end
        1: if (dg_status[i]) clears_kept++;
        default: begin
          clears_open++;
          open_dg_status(dg_set_until[i]);
        end
      endcase
    end
    if (mask[5] && mask[6] && at_edge > dg_open_until) dg_status_open = 1'b0;
    unsettle(REG_DG_STATUS, at_edge + 1);
  endfunction

  function void host_clear_dg_ignored(longint unsigned at_edge);
    dg_ignored = '0;
    unsettle(REG_DG_IGNORED, at_edge + 1);
  endfunction

  function void host_clear_irq(longint unsigned at_edge, logic [31:0] mask);
    logic [31:0] bits;
    int index[4];
    resolve(at_edge);
    index = '{IRQ_RX_DONE, IRQ_TIME_DIFF, IRQ_DG_ERR, IRQ_SPEED};
    bits = irq_bits_now();
    foreach (index[n]) begin
      int i;
      i = index[n];
      if (!mask[i]) continue;
      case (clear_outcome(irq_set_from[i], irq_set_until[i], at_edge))
        0: begin
          irq_put('0, 32'(1) << i);
          irq_either[i] = 1'b0;
          if (i == IRQ_DG_ERR) fork_in_irq = 1'b0;
        end
        1: if (bits[i]) clears_kept++;
        default: begin
          if (!irq_either[i]) clears_open++;
          irq_either[i] = 1'b1;
        end
      endcase
    end
    if (mask[IRQ_LINK]) ring.clear_irq_link(at_edge);
    if (mask[IRQ_TIME_DIFF] && mask[IRQ_DG_ERR] && at_edge > irq_open_until) irq_open = 1'b0;
    unsettle(REG_IRQ_STATUS, at_edge + 1);
  endfunction

  function void host_clear_rx_status(longint unsigned at_edge, logic [31:0] mask);
    logic [31:0] bits;
    logic [31:0] cleared;
    bits = rx_sticky();
    cleared = '0;
    for (int i = 0; i < 32; i++) begin
      if (!mask[i] || !RX_STICKY[i]) continue;
      case (clear_outcome(rx_set_from[i], rx_set_until[i], at_edge))
        0: begin
          cleared[i] = 1'b1;
          rx_either[i] = 1'b0;
        end
        1: if (bits[i]) clears_kept++;
        default: begin
          if (!rx_either[i]) clears_open++;
          rx_either[i] = 1'b1;
        end
      endcase
    end
    rx_sticky_put('0, cleared);
    unsettle(REG_RX_STATUS, at_edge + 1);
  endfunction
endclass
