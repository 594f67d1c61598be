// Otley-DC time base and host register model

// Time base: T(X) is the time held in the clock that ends at edge X
class odc_time_model;

  typedef enum {
    LAND_LOAD,
    LAND_STEP,
    LAND_TRIM
  } landing_e;

  typedef struct {
    longint unsigned land_edge;
    landing_e        kind;
    logic [63:0]     value;
  } landing_t;

  typedef struct {
    longint unsigned start_edge;
    logic [95:0]     start_time;
    int signed       trim;
  } segment_t;

  localparam int unsigned LAND_DELAY = 3;
  localparam int unsigned HISTORY = 4096;

  logic            [95:0] ref_time;
  longint unsigned        ref_edge;
  int signed              trim;
  landing_t               pending       [$];
  segment_t               history       [$];
  longint unsigned        strobe_edges  [$];

  function new();
    reset(0);
  endfunction

  // The first clock after reset ends at edge first_edge and holds zero
  function void reset(longint unsigned first_edge);
    ref_time = '0;
    ref_edge = first_edge;
    trim = 0;
    pending.delete();
    history.delete();
    strobe_edges.delete();
    save_segment();
  endfunction

  function void save_segment();
    segment_t item;
    item.start_edge = ref_edge;
    item.start_time = ref_time;
    item.trim = trim;
    if (history.size() != 0 && history[$].start_edge == ref_edge) void'(history.pop_back());
    history.push_back(item);
    if (history.size() > HISTORY) void'(history.pop_front());
  endfunction

  function logic [95:0] increment_of(int signed value);
    return {64'd1, NOMINAL_FRAC} + {{64{value[31]}}, value};
  endfunction

  function logic [95:0] increment();
    return increment_of(trim);
  endfunction

  // Time without landings after the reference edge
  function logic [95:0] nominal(longint unsigned x);
    return ref_time + 96'(x - ref_edge) * increment();
  endfunction

  function void apply_landings(longint unsigned x);
    logic [95:0] landed;
    while (pending.size() != 0 && pending[0].land_edge <= x) begin
      landing_t next;
      next = pending.pop_front();

      // Take nominal() into a variable first, because Verilator 5.052 drops
      // ref_time from it when its result is assigned to ref_time in the case
      landed = nominal(next.land_edge);
      case (next.kind)
        LAND_LOAD: ref_time = {next.value, 32'h0};
        LAND_STEP: ref_time = landed + {next.value, 32'h0};
        default: begin
          ref_time = landed;
          trim = int'(next.value);
        end
      endcase
      ref_edge = next.land_edge;
      save_segment();
    end
  endfunction

  // T(x), for any clock since reset that the history still holds
  function logic [95:0] at(longint unsigned x);
    apply_landings(x);
    if (x >= ref_edge) return nominal(x);
    for (int i = history.size() - 1; i >= 0; i--)
    if (history[i].start_edge <= x)
      return history[i].start_time + 96'(x - history[i].start_edge) * increment_of(history[i].trim);
    $error("time model: clock %0d is before the kept history", x);
    return 'x;
  endfunction

  // The time of every clock from the first one after reset on is known
  function bit known(longint unsigned x);
    return history.size() != 0 && x >= history[0].start_edge;
  endfunction

  // Insert a landing, keeping landings of one edge in arrival order
  function void add_landing(landing_t item);
    int index;
    index = pending.size();
    while (index > 0 && pending[index-1].land_edge > item.land_edge) index--;
    pending.insert(index, item);
    if (item.kind != LAND_TRIM && (strobe_edges.size() == 0 || strobe_edges[$] != item.land_edge))
      strobe_edges.push_back(item.land_edge);
  endfunction

  // Host load on the register path in clock path_edge; returns the strobe edge
  function longint unsigned host_load(longint unsigned path_edge, logic [63:0] value);
    landing_t item;
    item.land_edge = path_edge + LAND_DELAY;
    item.kind = LAND_LOAD;
    item.value = value;
    add_landing(item);
    return item.land_edge;
  endfunction

  // Host or offset step arriving in clock path_edge; a zero step is dropped
  // and returns 0
  function longint unsigned host_step(longint unsigned path_edge, logic [63:0] value);
    landing_t item;
    if (value == 0) return 0;
    item.land_edge = path_edge + LAND_DELAY;
    item.kind = LAND_STEP;
    item.value = value;
    add_landing(item);
    return item.land_edge;
  endfunction

  // Trim presented in clock k; it first advances the time from clock k+1 to
  // clock k+2
  function void present_trim(longint unsigned k, int signed value);
    landing_t item;
    item.land_edge = k + 1;
    item.kind = LAND_TRIM;
    item.value = 64'(value);
    add_landing(item);
  endfunction

  function ts_t timestamp(longint unsigned x);
    logic [95:0] now;
    now = at(x);
    return {now[95:32], now[31:24]};
  endfunction

endclass

// Register map as the host sees it through APB
class odc_host_model;

  typedef struct {
    longint unsigned edge_number;
    logic [NUM_IRQ-1:0] set_bits;
  } irq_event_t;

  typedef struct {
    longint unsigned edge_number;
    logic [7:0]      set_bits;
  } dg_event_t;

  typedef enum {
    DG_DELAY,
    DG_OFFSET,
    DG_ARM,
    DG_RING
  } dg_kind_e;

  typedef struct {
    longint unsigned path_edge;
    dg_kind_e        kind;
    logic [63:0]     data;
    logic [7:0]      strb;
    longint unsigned frame_sof;
  } dg_write_t;

  // Byte-interface spacing, in clocks
  localparam int unsigned DG_SPACING = 42;

  // Clocks from a port-0 start of frame to the clock after the last frame-job
  // result, with the sequencer idle so the job is granted in its request clock
  localparam int unsigned FRAME_JOB_DONE = 9;

  // Build
  int unsigned            num_ports;
  bit                     sync1_en;
  int unsigned            num_latch;
  bit                     fine_en;
  bit                     holdover_en;
  bit                     loop_diff_en;
  bit                     gbe_en;
  bit                     ring_en;
  bit                     ptp_en;
  logic            [31:0] fwd_default;

  odc_time_model          time_base;
  odc_ring_model          ring;
  odc_latch_model         latch;
  odc_ptp_model           ptp;

  // Host interface registers
  logic            [ 1:0] ctrl;
  logic     [NUM_IRQ-1:0] irq_enable;
  logic     [NUM_IRQ-1:0] irq_status;
  logic     [NUM_IRQ-1:0] irq_unknown;
  longint unsigned        irq_unknown_until;
  irq_event_t             irq_events                   [  $];

  // Interrupt bits that a host clear met inside their event window, so that
  // they are either set or clear until a host read decides them
  logic     [NUM_IRQ-1:0] irq_either;
  int unsigned            clears_open;
  int unsigned            clears_decided;

  // Snapshot, fraction store and staging
  bit                     snap_valid;
  logic            [11:3] snap_group;
  logic            [31:0] snap_high;
  bit                     snap_known;
  logic            [31:0] frac_store;
  bit                     stage_valid;
  logic            [11:3] stage_group;
  logic            [31:0] stage_data;
  logic            [ 3:0] stage_strb;

  // Registers of other units that host traffic can reach without frames
  logic            [31:0] delay;
  logic            [63:0] offset;
  logic            [ 7:0] dg_status;
  dg_event_t              dg_events                    [  $];
  logic            [15:0] dg_ignored;
  logic            [31:0] fwd                          [1:3];
  logic            [13:0] fwd_speed;
  bit                     rx_pending;
  logic            [63:0] sync0_start;
  logic            [31:0] sync0_cycle;
  logic            [17:0] sync0_width;
  logic            [31:0] sync1_shift;
  logic            [15:0] sync1_div;

  // Datagram engine as a master of the register path
  bit                     dg_compete[longint unsigned];
  dg_write_t              dg_writes                    [  $];
  bit                     dg_frame_open;
  bit                     dg_had_frame;
  bit                     dg_snap_valid;
  logic            [11:3] dg_snap_group;
  logic            [31:0] dg_delay_data;
  logic            [ 3:0] dg_delay_strb;
  logic            [63:0] dg_offset_data;
  logic            [ 7:0] dg_offset_strb;
  logic            [ 7:0] dg_ring_data;
  logic            [ 3:0] dg_ring_strb;

  // Last frame end, and the accesses of the open frame that meet commits of
  // the previous frame end under a broken spacing
  bit                     dg_end_seen;
  longint unsigned        dg_end_edge;
  bit                     dg_frame_deferred;
  bit                     dg_dropped;
  longint unsigned        dg_access_edge;
  bit                     dg_access_taken;

  // Clock in which the word being valued is on the path
  longint unsigned        query_edge;

  // Receive measurement state as RX_ARM shows it
  bit                     rx_armed;
  bit                     rx_frame_armed;
  longint unsigned        rx_settle_edge;
  longint unsigned        dg_sof_edge;

  // Drift servo and monitor, run one clock at a time behind the register path
  odc_servo_model         servo;
  longint unsigned        servo_clock;
  int unsigned            servo_step_index;
  longint unsigned        servo_diff_clock             [  $];
  logic            [31:0] servo_diff_value             [  $];

  function new(int unsigned num_ports, bit sync1_en, int unsigned num_latch, bit fine_en,
               bit holdover_en, bit loop_diff_en, bit gbe_en = 1'b1, bit ring_en = 1'b1,
               logic [31:0] fwd_default = 32'h0, logic [31:0] rfwd_default = 32'h0,
               bit ptp_en = 1'b0);
    this.num_ports = num_ports;
    this.sync1_en = sync1_en;
    this.num_latch = num_latch;
    this.fine_en = fine_en;
    this.holdover_en = holdover_en;
    this.loop_diff_en = loop_diff_en;
    this.gbe_en = gbe_en;
    this.ring_en = ring_en;
    this.ptp_en = ptp_en;
    this.fwd_default = fwd_default;
    ring = new(num_ports, ring_en, loop_diff_en, gbe_en, rfwd_default);
    time_base = new();
    latch = new(num_latch, fine_en, time_base);
    ptp = new(ptp_en, num_latch, time_base);
    if (ptp_en) latch.ptp_time = ptp.counter;
    servo = new(holdover_en);
    reset(0);
  endfunction

  // Reset released so that edge first_edge samples it high; the links stay up
  // in every clock
  function void reset(longint unsigned first_edge);
    time_base.reset(first_edge);
    latch.reset(first_edge);
    ptp.reset(first_edge);
    ring.reset();
    ring.link_sample(first_edge, 4'hF);
    query_edge = first_edge;
    ctrl = '0;
    irq_enable = '0;
    irq_status = '0;
    irq_unknown = '0;
    irq_unknown_until = 0;
    irq_events.delete();
    irq_either = '0;
    clears_open = 0;
    clears_decided = 0;
    snap_valid = 1'b0;
    snap_group = '0;
    snap_high = '0;
    snap_known = 1'b1;
    frac_store = '0;
    stage_valid = 1'b0;
    stage_group = '0;
    stage_data = '0;
    stage_strb = '0;
    delay = '0;
    offset = '0;
    dg_status = '0;
    dg_events.delete();
    dg_ignored = '0;
    foreach (fwd[k]) fwd[k] = fwd_built(k) ? fwd_default : 32'h0;
    fwd_speed = '0;
    rx_pending  = 1'b0;
    sync0_start = '0;
    sync0_cycle = '0;
    sync0_width = '0;
    sync1_shift = '0;
    sync1_div   = 16'd1;
    dg_compete.delete();
    dg_writes.delete();
    dg_frame_open = 1'b0;
    dg_had_frame = 1'b0;
    dg_snap_valid = 1'b0;
    dg_snap_group = '0;
    dg_delay_data = '0;
    dg_delay_strb = '0;
    dg_offset_data = '0;
    dg_offset_strb = '0;
    dg_ring_data = '0;
    dg_ring_strb = '0;
    dg_end_seen = 1'b0;
    dg_end_edge = 0;
    dg_frame_deferred = 1'b0;
    dg_dropped = 1'b0;
    dg_access_edge = 0;
    dg_access_taken = 1'b0;
    rx_armed = 1'b0;
    rx_frame_armed = 1'b0;
    rx_settle_edge = 0;
    dg_sof_edge = 0;
    servo.reset(first_edge);
    servo_clock = first_edge;
    servo_step_index = 0;
    servo_diff_clock.delete();
    servo_diff_value.delete();
  endfunction

  function logic [31:0] id_value();
    logic [31:0] value;
    value = '0;
    value[2:0] = 3'(num_ports);
    value[5:4] = 2'(num_latch);
    value[8] = sync1_en;
    value[9] = fine_en;
    value[10] = holdover_en;
    value[11] = loop_diff_en;
    value[12] = gbe_en;
    value[13] = ring_en;
    value[14] = ptp_en;
    value[23:16] = SPEC_VERSION;
    value[31:24] = SPEC_ID_MAGIC;
    return value;
  endfunction

  // Word addresses of the register map
  function bit mapped(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word <= 12'h00C) return 1'b1;
    if (word >= 12'h020 && word <= 12'h028) return 1'b1;
    if (word >= 12'h030 && word <= 12'h040) return 1'b1;
    if (word >= 12'h048 && word <= 12'h090) return 1'b1;
    if (word >= 12'h100 && word <= 12'h128) return 1'b1;
    if (word >= 12'h130 && word <= 12'h150) return 1'b1;
    if (word >= 12'h200 && word <= 12'h208) return 1'b1;
    if (word >= 12'h210 && word <= 12'h234) return 1'b1;
    if (word == 12'h300 || word == 12'h304) return 1'b1;
    if (word >= 12'h310 && word <= 12'h330) return 1'b1;
    if (word >= 12'h400 && word <= 12'h410) return 1'b1;
    if (word >= 12'h418 && word <= 12'h424) return 1'b1;
    if (word >= 12'h440 && word <= 12'h458) return 1'b1;
    return 1'b0;
  endfunction

  function bit fwd_built(int k);
    return loop_diff_en && k < int'(num_ports);
  endfunction

  // FWD_SPEED bits that are built: two a port, only with gigabit ports, and
  // two more for RFWDk with cable redundancy
  function logic [31:0] fwd_speed_mask();
    logic [31:0] mask;
    mask = '0;
    for (int k = 1; k <= 3; k++) begin
      if (gbe_en && fwd_built(k)) mask[2*k-2+:2] = 2'b11;
      if (gbe_en && fwd_built(k) && ring_en) mask[8+2*k-2+:2] = 2'b11;
    end
    return mask;
  endfunction

  // IRQ_STATUS and IRQ_ENABLE bits that the build contains
  function logic [NUM_IRQ-1:0] irq_built();
    logic [NUM_IRQ-1:0] mask;
    mask = '1;
    mask[IRQ_SYNC1] = sync1_en;
    mask[IRQ_LATCH0] = num_latch >= 1;
    mask[IRQ_LATCH1] = num_latch >= 2;
    mask[IRQ_LATCH_OVERRUN] = num_latch >= 1;
    mask[IRQ_SPEED] = gbe_en;
    mask[IRQ_LINK] = ring_en;
    mask[IRQ_PAIR] = ptp_en;
    return mask;
  endfunction

  // Timed interrupt events
  function void add_irq_event(longint unsigned edge_number, logic [NUM_IRQ-1:0] bits);
    irq_event_t item;
    int index;
    item.edge_number = edge_number;
    item.set_bits = bits;
    index = irq_events.size();
    while (index > 0 && irq_events[index-1].edge_number > edge_number) index--;
    irq_events.insert(index, item);
  endfunction

  // Run the LATCH unit up to clock x and take its interrupt events
  function void latch_settle(longint unsigned x);
    latch.settle(x);
    while (latch.irq_q.size() != 0) begin
      odc_latch_irq_t item;
      item = latch.irq_q.pop_front();
      if (item.window_end != 0) irq_event_window(item.set_bits, item.window_end);
      else add_irq_event(item.edge_number, item.set_bits);
    end
  endfunction

  // Apply every update of an edge before clock x, so the state is the one
  // held in clock x
  function void settle(longint unsigned x);
    latch_settle(x);
    while (dg_writes.size() != 0 && dg_writes[0].path_edge < x)
    apply_dg_write(dg_writes.pop_front());
    if (x > servo_clock) servo_run(x - 1);
    ptp_settle(x);
    while (irq_events.size() != 0 && irq_events[0].edge_number < x) begin
      irq_event_t item;
      item = irq_events.pop_front();
      irq_status |= item.set_bits & irq_built();
      irq_either &= ~item.set_bits;
    end
    if (irq_unknown != 0 && x > irq_unknown_until) begin
      irq_status |= irq_unknown & irq_built();
      irq_unknown = '0;
    end
    while (dg_events.size() != 0 && dg_events[0].edge_number < x)
      dg_status |= dg_events.pop_front().set_bits;
  endfunction

  // DG_STATUS bits set at the end of clock n, and the IRQ_DG_ERR event in the
  // clock after it
  function void dg_event(longint unsigned n, logic [7:0] bits);
    dg_event_t item;
    int index;
    item.edge_number = n;
    item.set_bits = bits;
    index = dg_events.size();
    while (index > 0 && dg_events[index-1].edge_number > n) index--;
    dg_events.insert(index, item);
    add_irq_event(n + 1, NUM_IRQ'(1) << IRQ_DG_ERR);
  endfunction

  // A host read of IRQ_STATUS in clock x, once no event window is open,
  // decides the bits that a clear left either set or clear
  function void decide(logic [11:0] addr, longint unsigned x, logic [31:0] seen);
    if ({addr[11:2], 2'b00} != REG_IRQ_STATUS || irq_either == '0) return;
    settle(x);
    if ((irq_unknown & irq_either) != '0) return;
    irq_status = (irq_status & ~irq_either) | (NUM_IRQ'(seen) & irq_either);
    clears_decided += $countones(irq_either);
    irq_either = '0;
  endfunction

  // Run the pair up to clock x and take its IRQ_PAIR events
  function void ptp_settle(longint unsigned x);
    ptp.settle(x);
    while (ptp.irq_clocks.size() != 0)
      add_irq_event(ptp.irq_clocks.pop_front(), NUM_IRQ'(1) << IRQ_PAIR);
  endfunction

  // Expected o_irq in clock x, with known = 0 where it cannot be predicted
  function void irq_output(longint unsigned x, output logic value, output bit known);
    settle(x - 1);
    value = |(irq_status & irq_enable & irq_built() & ~irq_either);
    known = ((irq_unknown | irq_either) & irq_enable) == 0 || value;
  endfunction

  // Time difference that reaches the servo in clock c, with its TIME_DIFF event
  function void servo_difference(longint unsigned c, logic [31:0] value);
    int index;
    if (c < servo_clock) $error("host model: difference for clock %0d after the servo ran", c);
    index = servo_diff_clock.size();
    while (index > 0 && servo_diff_clock[index-1] > c) index--;
    servo_diff_clock.insert(index, c);
    servo_diff_value.insert(index, value);
    add_irq_event(c, 15'(1) << IRQ_TIME_DIFF);
  endfunction

  // Run the servo through clock last, with a register write in clock last
  function void servo_run(longint unsigned last, bit write_last = 1'b0, logic [11:0] addr = '0,
                          logic [63:0] data = '0, logic [7:0] strb = '0);
    odc_servo_in_t  in;
    odc_servo_out_t out;
    while (servo_clock <= last) begin
      in = '{default: '0};

      // Collect the inputs of this clock; a reference node updates TIME_DIFF
      // without raising o_tdiff_valid
      if (servo_diff_clock.size() != 0 && servo_diff_clock[0] == servo_clock) begin
        in.tdiff_valid = !ctrl[1];
        in.tdiff = servo_diff_value[0];
        void'(servo_diff_clock.pop_front());
        void'(servo_diff_value.pop_front());
      end
      while (servo_step_index < time_base.strobe_edges.size() &&
             time_base.strobe_edges[servo_step_index] < servo_clock)
      servo_step_index++;
      in.step = servo_step_index < time_base.strobe_edges.size() &&
          time_base.strobe_edges[servo_step_index] == servo_clock;
      in.servo_en = ctrl[0];
      in.reference = ctrl[1];
      if (write_last && servo_clock == last) begin
        in.reg_wr = 1'b1;
        in.reg_addr = addr;
        in.reg_wdata = data;
        in.reg_wstrb = strb;
      end


      servo.clock(in, out);
      if (out.trim != servo.trim_presented) time_base.present_trim(servo_clock, out.trim);
      servo.trim_presented = out.trim;
      if (out.irq_lock) add_irq_event(servo_clock, 15'(1) << IRQ_LOCK);
      if (out.irq_phase) add_irq_event(servo_clock, 15'(1) << IRQ_PHASE_ALARM);
      if (out.irq_freq) add_irq_event(servo_clock, 15'(1) << IRQ_FREQ_ALARM);
      if (out.irq_ref_lost) add_irq_event(servo_clock, 15'(1) << IRQ_REF_LOST);
      servo_clock++;
    end
  endfunction

  function logic [63:0] group_value(logic [11:3] group, longint unsigned x, output bit known);
    logic [95:0] now;
    known = 1'b1;
    case ({
      group, 3'b000
    })
      REG_SYSTIME_LO: begin
        now   = time_base.at(x);
        known = time_base.known(x);
        return now[95:32];
      end
      REG_OFFSET_LO: return offset;
      REG_SYNC0_START_LO: return sync0_start;
      REG_LATCH0_RISE_LO, REG_LATCH0_FALL_LO, REG_LATCH1_RISE_LO, REG_LATCH1_FALL_LO:
      return latch.group_value(group, x, known);
      default: return '0;
    endcase
  endfunction

  // Value of a 32-bit register word as the host or a datagram reads it
  function logic [31:0] word_value(logic [11:0] word);
    case (word)
      REG_ID: return id_value();
      REG_CTRL: return {30'b0, ctrl};
      REG_IRQ_STATUS: return 32'(irq_status);
      REG_IRQ_ENABLE: return 32'(irq_enable);
      REG_SYSTIME_FRAC: return frac_store;
      REG_TRIM: return time_base.trim;
      REG_DELAY: return delay;
      REG_DG_STATUS: return {15'b0, ring.stale_at(query_edge), 8'b0, dg_status};
      REG_DG_IGNORED: return {16'b0, dg_ignored};
      REG_RX_ARM: return {30'b0, rx_pending, rx_armed};
      REG_FWD1: return fwd_built(1) ? fwd[1] : '0;
      REG_FWD2: return fwd_built(2) ? fwd[2] : '0;
      REG_FWD3: return fwd_built(3) ? fwd[3] : '0;
      REG_FWD_SPEED: return {18'b0, fwd_speed} & fwd_speed_mask();
      REG_RFWD1: return ring.rfwd_word(1);
      REG_RFWD2: return ring.rfwd_word(2);
      REG_RFWD3: return ring.rfwd_word(3);
      REG_RING: return ring.ring_word(query_edge);
      REG_LINK: return ring.link_word(query_edge);
      REG_SYNC0_CYCLE: return sync0_cycle;
      REG_SYNC0_WIDTH: return {14'b0, sync0_width};
      REG_SYNC1_SHIFT: return sync1_en ? sync1_shift : '0;
      REG_SYNC1_DIV: return sync1_en ? {16'b0, sync1_div} : '0;
      REG_LATCH_CTRL, REG_LATCH_STATUS, REG_LATCH_FRAC, REG_LATCH0_RISE_LO, REG_LATCH0_RISE_HI,
      REG_LATCH0_FALL_LO, REG_LATCH0_FALL_HI, REG_LATCH1_RISE_LO, REG_LATCH1_RISE_HI,
      REG_LATCH1_FALL_LO, REG_LATCH1_FALL_HI:
      return latch.word_value(word);
      REG_SERVO_STATUS, REG_HOST_TRIM, REG_SERVO_GAIN, REG_TRIM_CLAMP, REG_SLEW_ACQ,
          REG_SLEW_TRACK, REG_LOCK_THRESH, REG_UNLOCK_THRESH, REG_LOCK_COUNT, REG_REF_TIMEOUT,
          REG_FREERUN_INTERVAL, REG_PHASE_ALARM, REG_FREQ_ALARM:
      return servo.reg_value(word);
      default: return '0;
    endcase
  endfunction

  // Group of two 32-bit registers as a datagram read sees it in clock x
  function logic [63:0] peek_group(logic [11:3] group, longint unsigned x);
    bit known;
    settle(x);
    query_edge = x;
    if (group[11:7] == PTP_BLOCK) return ptp.group_value(group, x);
    if (group == REG_OFFSET_LO[11:3] || group == REG_SYNC0_START_LO[11:3])
      return group_value(group, x, known);
    return {word_value({group, 3'b100}), word_value({group, 3'b000})};
  endfunction

  // Host read on the register path in clock x
  function void read(logic [11:0] addr, longint unsigned x, output logic [31:0] data,
                     output logic [31:0] care, output logic slverr);
    logic [11:0] word;
    logic [11:3] group;
    logic [63:0] value64;
    logic [95:0] now;
    bit          known;

    settle(x);
    query_edge = x;
    word   = {addr[11:2], 2'b00};
    group  = word[11:3];
    data   = '0;
    care   = '1;
    slverr = !mapped(word);
    if (slverr) return;

    if (word[11:7] == PTP_BLOCK) begin
      data = ptp.read(word, x);
      return;
    end

    if (is_reg64(group)) begin
      value64 = group_value(group, x, known);
      if (!word[2]) begin
        data = value64[31:0];
        if (!known) care = '0;
        snap_valid = 1'b1;
        snap_group = group;
        snap_high  = value64[63:32];
        snap_known = known;
        if (word == REG_SYSTIME_LO) begin
          now = time_base.at(x);
          frac_store = now[31:0];
        end
      end else if (snap_valid && snap_group == group) begin
        data = snap_high;
        if (!snap_known) care = '0;
        snap_valid = 1'b0;
      end else begin
        data = value64[63:32];
        if (!known) care = '0;
      end
      return;
    end

    void'(time_base.at(x));
    data = word_value(word);
    if (word == REG_IRQ_STATUS) care = ~32'(irq_unknown | irq_either);
    if (word == REG_RX_ARM && x < rx_settle_edge) care[0] = 1'b0;
    care &= latch.word_care(word, x);
  endfunction

  // Mark interrupt bits whose event clock is not known before window_end
  function void irq_event_window(logic [NUM_IRQ-1:0] bits, longint unsigned window_end);
    irq_unknown |= bits & irq_built();
    if (window_end > irq_unknown_until) irq_unknown_until = window_end;
  endfunction

  // Datagram write bytes that the engine ignores, sampled at edge n
  function void datagram_ignored(int unsigned count, longint unsigned n);
    dg_ignored = (32'(dg_ignored) + count > 65535) ? 16'hFFFF : 16'(32'(dg_ignored) + count);
    dg_event(n, 8'h80);
  endfunction

  // Clock in which a host access whose setup phase is sampled at edge setup
  // is placed: the first clock from the setup clock on in which no datagram
  // access competes. It is on the path in the next clock.
  function longint unsigned host_place(longint unsigned setup);
    longint unsigned clock;
    clock = setup;
    while (dg_compete.exists(clock)) clock++;
    return clock;
  endfunction

  // Datagram access competing in clock c, on the path in clock c + 1
  function void dg_access(longint unsigned c);
    dg_compete[c] = 1'b1;
  endfunction

  function void dg_queue(longint unsigned path_edge, dg_kind_e kind, logic [63:0] data,
                         logic [7:0] strb);
    dg_write_t item;
    int index;
    item.path_edge = path_edge;
    item.kind = kind;
    item.data = data;
    item.strb = strb;
    item.frame_sof = dg_sof_edge;
    index = dg_writes.size();
    while (index > 0 && dg_writes[index-1].path_edge > path_edge) index--;
    dg_writes.insert(index, item);
  endfunction

  // SPACING for an early byte, frame end or start of frame at edge n
  function void dg_spacing(longint unsigned n);
    dg_event(n, 8'h02);
  endfunction

  // Clock in which the last commit of an earlier frame end competes, when
  // that is after edge n, or 0
  function longint unsigned dg_waiting_commit(longint unsigned n);
    longint unsigned last;
    last = 0;
    foreach (dg_writes[i])
      if (dg_writes[i].kind != DG_ARM && dg_writes[i].path_edge - 1 > n && dg_writes[i].path_edge - 1 > last)
        last = dg_writes[i].path_edge - 1;
    return last;
  endfunction

  // Access of a byte of the open frame sampled at edge n. The first one that
  // meets waiting commits competes in clock n + 1 and moves each commit of that
  // clock or later one clock on; a later one before the last commit is dropped.
  // Returns 0 for a dropped access. The read and the RX_ARM write of one byte
  // are one access.
  function bit dg_frame_access(longint unsigned n);
    longint unsigned last;
    longint unsigned moved[$];
    if (n == dg_access_edge) return dg_access_taken;
    dg_access_edge = n;
    dg_access_taken = 1'b0;
    last = dg_waiting_commit(n);
    if (last != 0 && dg_frame_deferred) return 1'b0;
    if (last != 0) begin
      dg_frame_deferred = 1'b1;
      foreach (dg_writes[i]) begin
        if (dg_writes[i].kind == DG_ARM || dg_writes[i].path_edge - 1 < n + 1) continue;
        dg_compete.delete(dg_writes[i].path_edge - 1);
        dg_writes[i].path_edge++;
        moved.push_back(dg_writes[i].path_edge - 1);
      end
      foreach (moved[i]) dg_access(moved[i]);
    end
    dg_access(n + 1);
    dg_access_taken = 1'b1;
    return 1'b1;
  endfunction

  // Measurement complete in clock x: ARMED is clear in a read in x, and the
  // event pulses in x
  function void rx_complete(longint unsigned x);
    rx_armed = 1'b0;
    rx_settle_edge = x;
    add_irq_event(x, 15'(1) << IRQ_RX_DONE);
  endfunction

  // A measurement starts for the current frame in clock x, at its start of
  // frame or at a datagram arm. One built port completes when RX0 is written:
  // two clocks after an arm that finds port 0 converted, or in the clock after
  // the last result of the frame job.
  function void rx_start(longint unsigned x, bit at_sof);
    rx_pending = 1'b0;
    rx_frame_armed = 1'b1;
    rx_armed = 1'b1;
    ring.arm(x);
    if (num_ports == 1) begin
      if (at_sof) begin
        rx_complete(x + FRAME_JOB_DONE);
      end else begin
        if (x < dg_sof_edge + SEQ_BUDGET + 2)
          $error("host model: datagram arm in clock %0d before port 0 is surely converted", x);
        rx_complete(x + 2);
      end
    end
  endfunction

  // Every OFFSET write on the path in clock x steps the time by its change,
  // three clocks later, and a change of zero raises no strobe
  function void offset_step(longint unsigned x, logic [63:0] delta);
    longint unsigned strobe_edge;
    strobe_edge = time_base.host_step(x, delta);
    if (strobe_edge != 0) add_irq_event(strobe_edge, 15'(1) << IRQ_STEP);
  endfunction

  // Apply a datagram write at the end of its path clock
  function void apply_dg_write(dg_write_t item);
    logic [63:0] old_offset;
    case (item.kind)
      DG_DELAY: begin
        delay = merge(delay, item.data[31:0], item.strb[3:0]);
        ring.delay_write(item.path_edge, 1'b1, item.frame_sof);
      end
      DG_RING: ring.write_ring(item.path_edge, item.data[7:0], item.strb[0]);
      DG_OFFSET: begin
        old_offset = offset;
        offset = {
          merge(offset[63:32], item.data[63:32], item.strb[7:4]),
          merge(offset[31:0], item.data[31:0], item.strb[3:0])
        };
        offset_step(item.path_edge, offset - old_offset);
      end
      default: begin
        // Arm the current frame once; a later arm of the same frame has no effect
        if (dg_had_frame && !rx_frame_armed) rx_start(item.path_edge, 1'b0);
      end
    endcase
  endfunction

  // Port-0 start of frame sampled at edge n, with the path idle around it
  function void dg_start_of_frame(longint unsigned n);
    settle(n);
    if (dg_frame_open) begin
      ptp.datagram_abort();
      dg_event(n, 8'h08);
    end
    if (dg_end_seen && n < dg_end_edge + DG_SPACING) dg_spacing(n);
    if (dg_had_frame && n < dg_sof_edge + SEQ_BUDGET + 2)
      $error("host model: start of frame %0d clocks after the previous one is not modeled", n - dg_sof_edge);
    dg_frame_open  = 1'b1;
    dg_had_frame   = 1'b1;
    dg_frame_deferred = 1'b0;
    dg_snap_valid  = 1'b0;
    dg_delay_strb  = '0;
    dg_offset_strb = '0;
    dg_ring_strb   = '0;
    void'(ring.accept_sof0(n));

    // Close a measurement of the previous frame in the next clock and take a
    // pending host arm
    if (rx_armed) rx_complete(n + 1);
    rx_armed = 1'b0;
    rx_frame_armed = 1'b0;
    dg_sof_edge = n;
    if (rx_pending) rx_start(n, 1'b1);
  endfunction

  // Datagram read strobe sampled at edge n. Returns the clock in which its
  // group is read on the path, or 0 when the strobe makes no access.
  // A read dropped behind waiting commits returns 0 and sets dg_dropped.
  function longint unsigned dg_read_strobe(logic [11:0] addr, longint unsigned n);
    dg_dropped = 1'b0;
    if (!dg_frame_open) return 0;
    if (n < dg_sof_edge + DG_SPACING) dg_spacing(n);
    if (addr >= REG_SYSTIME_LO && addr <= REG_SYSTIME_HI + 12'h3) return 0;
    if (dg_snap_valid && dg_snap_group == addr[11:3]) return 0;
    if (!dg_frame_access(n)) begin
      dg_dropped = 1'b1;
      return 0;
    end
    dg_snap_valid = 1'b1;
    dg_snap_group = addr[11:3];
    return n + 2;
  endfunction

  // Datagram write strobe sampled at edge n (not a system-time byte)
  // A DELAY, OFFSET or RING byte before the last waiting commit of the
  // previous frame end is dropped, and so is an RX_ARM byte whose access is.
  function void dg_write_strobe(logic [11:0] addr, logic [7:0] data, longint unsigned n);
    bit staged_write;
    dg_dropped = 1'b0;
    if (!dg_frame_open) return;
    if (n < dg_sof_edge + DG_SPACING) dg_spacing(n);
    if (addr >= REG_SYSTIME_LO && addr <= REG_SYSTIME_HI + 12'h3) begin
      $error("host model: reference writes are not modeled (byte 0x%03h)", addr);
      return;
    end
    staged_write = addr[11:2] == REG_DELAY[11:2] || addr[11:3] == REG_OFFSET_LO[11:3] ||
        (ring_en && addr[11:2] == REG_RING[11:2]);
    if (staged_write && dg_waiting_commit(n) != 0) begin
      dg_dropped = 1'b1;
      return;
    end
    if (addr[11:2] == REG_DELAY[11:2]) begin
      dg_delay_data[8*addr[1:0]+:8] = data;
      dg_delay_strb[addr[1:0]] = 1'b1;
    end else if (addr[11:3] == REG_OFFSET_LO[11:3]) begin
      dg_offset_data[8*addr[2:0]+:8] = data;
      dg_offset_strb[addr[2:0]] = 1'b1;
    end else if (addr[11:2] == REG_RX_ARM[11:2]) begin
      if (dg_frame_access(n)) dg_queue(n + 2, DG_ARM, '0, '0);
      else dg_dropped = 1'b1;
    end else if (ring_en && addr[11:2] == REG_RING[11:2]) begin
      dg_ring_data[8*addr[1:0]+:8] = data;
      dg_ring_strb[addr[1:0]] = 1'b1;
    end else if (addr != REG_PAIR_ARM || !ptp.datagram_arm_byte(data, n)) begin
      datagram_ignored(1, n);
    end
  endfunction

  // Frame end sampled at edge n; a good one commits DELAY, then OFFSET
  function void dg_frame_end(bit ok, longint unsigned n);
    longint unsigned clock;
    if (!dg_frame_open) return;
    dg_frame_open = 1'b0;
    if (ok && n < dg_sof_edge + DG_SPACING) dg_spacing(n);
    dg_end_seen = 1'b1;
    dg_end_edge = n;

    // A byte in the clock of the frame end that makes an access goes first
    clock = dg_compete.exists(n + 1) ? n + 2 : n + 1;
    ptp.datagram_frame_end(ok, n);
    if (!ok) begin
      dg_event(n, 8'h04);
    end else begin
      if (dg_delay_strb != 0) begin
        dg_access(clock);
        dg_queue(clock + 1, DG_DELAY, {32'h0, dg_delay_data}, {4'h0, dg_delay_strb});
        clock++;
      end
      if (dg_offset_strb != 0) begin
        dg_access(clock);
        dg_queue(clock + 1, DG_OFFSET, dg_offset_data, dg_offset_strb);
        clock++;
      end
      if (dg_ring_strb != 0) begin
        dg_access(clock);
        dg_queue(clock + 1, DG_RING, {32'h0, dg_ring_data}, {4'h0, dg_ring_strb});
      end
    end
    dg_delay_strb  = '0;
    dg_offset_strb = '0;
    dg_ring_strb   = '0;
  endfunction

  function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  function logic [31:0] strb_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Host write on the register path in clock x
  function void write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, longint unsigned x,
                      output logic slverr);
    logic            [11:0] word;
    logic            [11:3] group;
    logic            [63:0] wdata;
    logic            [ 7:0] wstrb;
    logic            [63:0] old_offset;
    longint unsigned        strobe_edge;

    settle(x);
    word   = {addr[11:2], 2'b00};
    group  = word[11:3];
    slverr = !mapped(word);

    // Run the servo through this clock, with the write when it owns the word
    if (!slverr && word >= REG_SERVO_STATUS && word <= REG_FREQ_ALARM)
      servo_run(x, 1'b1, word, word[2] ? {data, 32'h0} : {32'h0, data},
                word[2] ? {strb, 4'h0} : {4'h0, strb});
    else servo_run(x);
    if (slverr) return;

    // PTP block, with its own staging
    if (word[11:7] == PTP_BLOCK) begin
      if (ptp_en && word == REG_PTP_CTRL) latch.write(word, data, strb, x);
      void'(ptp.write(word, data, strb, x));
      return;
    end

    // Stage low words and forward whole groups
    if (is_reg64(group)) begin
      if (!word[2]) begin
        stage_valid = 1'b1;
        stage_group = group;
        stage_data  = data;
        stage_strb  = strb;
        return;
      end
      if (stage_valid && stage_group == group) begin
        wdata = {data, stage_data};
        wstrb = {strb, stage_strb};
        stage_valid = 1'b0;
      end else begin
        wdata = {data, 32'h0};
        wstrb = {strb, 4'h0};
      end
      case ({
        group, 3'b000
      })
        REG_LOAD_LO: begin
          if (strb != 0) begin
            strobe_edge =
                time_base.host_load(x, wdata & {strb_mask(wstrb[7:4]), strb_mask(wstrb[3:0])});
            add_irq_event(strobe_edge, 15'(1) << IRQ_STEP);
          end
        end
        REG_STEP_LO: begin
          if (strb != 0) begin
            strobe_edge =
                time_base.host_step(x, wdata & {strb_mask(wstrb[7:4]), strb_mask(wstrb[3:0])});
            if (strobe_edge != 0) add_irq_event(strobe_edge, 15'(1) << IRQ_STEP);
          end
        end
        REG_OFFSET_LO: begin
          old_offset = offset;
          offset = {
            merge(offset[63:32], wdata[63:32], wstrb[7:4]),
            merge(offset[31:0], wdata[31:0], wstrb[3:0])
          };
          offset_step(x, offset - old_offset);
        end
        REG_SYNC0_START_LO: begin
          sync0_start = {
            merge(sync0_start[63:32], wdata[63:32], wstrb[7:4]),
            merge(sync0_start[31:0], wdata[31:0], wstrb[3:0])
          };
        end
        default: ;
      endcase
      return;
    end

    case (word)
      REG_CTRL: ctrl = 2'(merge({30'b0, ctrl}, data, strb));
      REG_IRQ_STATUS: begin
        logic [NUM_IRQ-1:0] cleared;
        logic [NUM_IRQ-1:0] open;

        // A bit whose event window is still open may be set on either side
        // of the clear
        cleared = NUM_IRQ'(data & strb_mask(strb));
        open = cleared & irq_unknown & irq_built();
        clears_open += $countones(open & ~irq_either);
        irq_either = (irq_either & ~cleared) | open;
        irq_status &= ~cleared;
      end
      REG_IRQ_ENABLE: irq_enable = NUM_IRQ'(merge(32'(irq_enable), data, strb)) & irq_built();
      REG_DELAY: begin
        delay = merge(delay, data, strb);
        if (strb != 0) ring.delay_write(x, 1'b0);
      end
      REG_RING: ring.write_ring(x, data[7:0], strb[0]);
      REG_RFWD1: ring.write_rfwd(1, data, strb);
      REG_RFWD2: ring.write_rfwd(2, data, strb);
      REG_RFWD3: ring.write_rfwd(3, data, strb);
      REG_LINK: ring.clear_changed(x, 4'((data & strb_mask(strb)) >> 8));
      REG_DG_STATUS: dg_status &= ~8'(data & strb_mask(strb));
      REG_DG_IGNORED: if (strb != 0) dg_ignored = '0;
      REG_RX_ARM: if (strb != 0) rx_pending = 1'b1;
      REG_FWD1: if (fwd_built(1)) fwd[1] = merge(fwd[1], data, strb);
      REG_FWD2: if (fwd_built(2)) fwd[2] = merge(fwd[2], data, strb);
      REG_FWD3: if (fwd_built(3)) fwd[3] = merge(fwd[3], data, strb);
      REG_FWD_SPEED: fwd_speed = 14'(merge({18'b0, fwd_speed}, data, strb) & fwd_speed_mask());
      REG_SYNC0_CYCLE: sync0_cycle = merge(sync0_cycle, data, strb);
      REG_SYNC0_WIDTH: sync0_width = 18'(merge({14'b0, sync0_width}, data, strb));
      REG_SYNC1_SHIFT: if (sync1_en) sync1_shift = merge(sync1_shift, data, strb);
      REG_SYNC1_DIV: if (sync1_en) sync1_div = 16'(merge({16'b0, sync1_div}, data, strb));
      REG_LATCH_CTRL, REG_LATCH_STATUS: latch.write(word, data, strb, x);
      default: ;
    endcase
  endfunction

endclass
