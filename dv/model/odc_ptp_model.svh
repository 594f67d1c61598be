// Otley-DC PTP time domain model

typedef class odc_time_model;

// Arm of the time pair acting in one clock
typedef struct {
  longint unsigned clock;
  bit              from_datagram;
  bit              mode;
} odc_pair_arm_t;

class odc_ptp_model;

  // Datagram arms act this many clocks after the frame end edge
  localparam int unsigned DG_ARM_ACT = PAIR_DG_DELAY + 1;

  // Build
  bit                     ptp_en;
  int unsigned            num_latch;

  // PTP time and the system time it pairs with
  odc_time_model          counter;
  odc_time_model          time_base;

  // Registers
  int signed              trim;
  logic            [ 1:0] latch_ptp;
  bit                     pair_dg;
  logic            [31:0] frac_store;

  // Second staging and snapshot
  bit                     stage_valid;
  logic            [11:3] stage_group;
  logic            [31:0] stage_data;
  logic            [ 3:0] stage_strb;
  bit                     snap_valid;
  logic            [11:3] snap_group;
  logic            [31:0] snap_high;

  // Time pair
  bit                     armed;
  bit                     valid;
  bit                     stale;
  bit                     mode;
  bit                     trigger;
  logic            [63:0] pair_sys;
  logic            [63:0] pair_ptp;
  logic            [15:0] pair_frac;
  longint unsigned        capture_clock;

  // PAIR_DG as written, with the clock from which each value holds
  longint unsigned        owner_clock   [$];
  bit                     owner_value   [$];

  // Arms waiting for their clock, SYNC0 levels and the processed clock
  odc_pair_arm_t          arms          [$];
  bit                     sync0_level   [longint unsigned];
  bit                     sync0_watched;
  longint unsigned        done_clock;
  longint unsigned        first_clock;

  // Datagram arm staged by the open frame
  bit                     dg_staged;
  bit                     dg_staged_mode;

  // IRQ_PAIR event clocks for the host model, and counts for the tests
  longint unsigned        irq_clocks    [$];
  int unsigned            captures;
  int unsigned            sync0_captures;
  int unsigned            arms_dropped;
  int unsigned            stale_sets;

  function new(bit ptp_en, int unsigned num_latch, odc_time_model time_base);
    this.ptp_en = ptp_en;
    this.num_latch = num_latch;
    this.time_base = time_base;
    counter = new();
    reset(0);
  endfunction

  // Reset released so that clock first_edge is the first clock after it
  function void reset(longint unsigned first_edge);
    counter.reset(first_edge);
    trim = 0;
    latch_ptp = '0;
    pair_dg = 1'b0;
    frac_store = '0;
    stage_valid = 1'b0;
    stage_group = '0;
    stage_data = '0;
    stage_strb = '0;
    snap_valid = 1'b0;
    snap_group = '0;
    snap_high = '0;
    armed = 1'b0;
    valid = 1'b0;
    stale = 1'b0;
    mode = 1'b0;
    trigger = 1'b0;
    pair_sys = '0;
    pair_ptp = '0;
    pair_frac = '0;
    capture_clock = 0;
    owner_clock.delete();
    owner_value.delete();
    arms.delete();
    sync0_level.delete();
    sync0_watched = 1'b0;
    first_clock = first_edge;
    done_clock = (first_edge == 0) ? 0 : first_edge - 1;
    dg_staged = 1'b0;
    dg_staged_mode = 1'b0;
    irq_clocks.delete();
    captures = 0;
    sync0_captures = 0;
    arms_dropped = 0;
    stale_sets = 0;
  endfunction

  // PTP_TRIM saturation on write
  static function int signed saturate(logic [31:0] value);
    int signed v;
    v = int'(value);
    if (v > TRIM_CLAMP_MAX) return TRIM_CLAMP_MAX;
    if (v < -TRIM_CLAMP_MAX) return -TRIM_CLAMP_MAX;
    return v;
  endfunction

  function logic [1:0] latch_mask();
    return (num_latch >= 2) ? 2'b11 : (num_latch == 1) ? 2'b01 : 2'b00;
  endfunction

  // PAIR_DG as held in clock k
  function bit owner_at(longint unsigned k);
    bit value;
    value = 1'b0;
    foreach (owner_clock[i]) if (owner_clock[i] <= k) value = owner_value[i];
    return value;
  endfunction

  // o_sync0 sampled at the edge that ends clock k
  function void sync0_sample(longint unsigned k, logic level);
    sync0_level[k] = (level === 1'b1);
    sync0_watched = 1'b1;
  endfunction

  function bit sync0_rise(longint unsigned k);
    bit now;
    bit earlier;
    now = sync0_level.exists(k) ? sync0_level[k] : 1'b0;
    earlier = sync0_level.exists(k - 1) ? sync0_level[k - 1] : 1'b0;
    return now && !earlier && k > first_clock;
  endfunction

  // Step strobe of a list of strobe clocks in clock k
  static function bit strobe_in(ref longint unsigned edges[$], input longint unsigned k);
    for (int i = edges.size() - 1; i >= 0; i--) begin
      if (edges[i] == k) return 1'b1;
      if (edges[i] < k) return 1'b0;
    end
    return 1'b0;
  endfunction

  function bit ptp_strobe(longint unsigned k);
    return strobe_in(counter.strobe_edges, k);
  endfunction

  function bit sys_strobe(longint unsigned k);
    return strobe_in(time_base.strobe_edges, k);
  endfunction

  function void add_arm(longint unsigned k, bit from_datagram, bit arm_mode);
    odc_pair_arm_t item;
    int index;
    item.clock = k;
    item.from_datagram = from_datagram;
    item.mode = arm_mode;
    index = arms.size();
    while (index > 0 && arms[index-1].clock > k) index--;
    arms.insert(index, item);
  endfunction

  // Take the pair of clock k
  function void capture(longint unsigned k, bit by_sync0);
    logic [95:0] sys;
    logic [95:0] ptp;
    sys = time_base.at(k);
    ptp = counter.at(k);
    pair_sys = sys[95:32];
    pair_ptp = ptp[95:32];
    pair_frac = {ptp[31:24], sys[31:24]};
    capture_clock = k;
    valid = 1'b1;
    armed = 1'b0;
    trigger = by_sync0;
    captures++;
    if (by_sync0) sync0_captures++;
    irq_clocks.push_back(k + 1);
  endfunction

  // Clock k of the pair: the arm that PAIR_DG accepts, a SYNC0 capture, STALE
  function void process(longint unsigned k);
    bit have_arm;
    bit arm_mode;
    bit owner;
    bit strobe;
    bit was_valid;

    owner = owner_at(k);
    have_arm = 1'b0;
    arm_mode = 1'b0;
    while (arms.size() != 0 && arms[0].clock <= k) begin
      odc_pair_arm_t item;
      item = arms.pop_front();
      if (item.clock != k) continue;
      if (item.from_datagram == owner) begin
        have_arm = 1'b1;
        arm_mode = item.mode;
      end else begin
        arms_dropped++;
      end
    end

    if (armed && sync0_watched && !sync0_level.exists(k))
      $error("PTP model: clock %0d of a SYNC0 arm processed before o_sync0 was sampled", k);

    was_valid = valid;
    strobe = sys_strobe(k) || ptp_strobe(k);
    if (have_arm) begin
      valid = 1'b0;
      stale = 1'b0;
      mode  = arm_mode;
      if (arm_mode == PAIR_NOW) capture(k, 1'b0);
      else armed = 1'b1;
    end else if (armed && mode == PAIR_SYNC0 && sync0_rise(k)) begin
      capture(k, 1'b1);
    end else if (was_valid && strobe) begin
      if (!stale) stale_sets++;
      stale = 1'b1;
    end
    pair_dg = owner_at(k + 1);
    sync0_level.delete(k - 1);
  endfunction

  // Process every clock before x, so the state is the one held in clock x
  function void settle(longint unsigned x);
    if (!ptp_en) return;
    while (done_clock + 1 < x) begin
      done_clock++;
      if (done_clock >= first_clock) process(done_clock);
    end
  endfunction

  function logic [31:0] status_word();
    return {27'b0, trigger, mode, stale, valid, armed};
  endfunction

  function logic [31:0] ctrl_word();
    return {23'b0, pair_dg, 6'b0, latch_ptp & latch_mask()};
  endfunction

  // 64-bit group of the PTP block in clock x
  function logic [63:0] group_value(logic [11:3] group, longint unsigned x);
    logic [95:0] now;
    if (!ptp_en) return '0;
    case ({
      group, 3'b000
    })
      REG_PTP_CTRL: return {32'(trim), ctrl_word()};
      REG_PTP_TIME_LO: begin
        now = counter.at(x);
        return now[95:32];
      end
      REG_PTP_TIME_FRAC: begin
        now = counter.at(x);
        return {32'h0, now[31:0]};
      end
      REG_PAIR_STATUS: return {32'h0, status_word()};
      REG_PAIR_SYS_LO: return pair_sys;
      REG_PAIR_PTP_LO: return pair_ptp;
      REG_PAIR_FRAC: return {48'h0, pair_frac};
      default: return '0;
    endcase
  endfunction

  // Word as a datagram group read in clock x sees it
  function logic [31:0] datagram_word(logic [11:0] word, longint unsigned x);
    logic [63:0] value;
    settle(x);
    value = group_value(word[11:3], x);
    return word[2] ? value[63:32] : value[31:0];
  endfunction

  // Host read on the register path in clock x, after settle(x)
  function logic [31:0] read(logic [11:0] word, longint unsigned x);
    logic [63:0] value;
    logic [95:0] now;
    if (!ptp_en) return '0;
    if (is_ptp_reg64(word[11:3])) begin
      value = group_value(word[11:3], x);
      if (!word[2]) begin
        snap_valid = 1'b1;
        snap_group = word[11:3];
        snap_high  = value[63:32];
        if (word == REG_PTP_TIME_LO) begin
          now = counter.at(x);
          frac_store = now[31:0];
        end
        return value[31:0];
      end
      if (snap_valid && snap_group == word[11:3]) begin
        snap_valid = 1'b0;
        return snap_high;
      end
      return value[63:32];
    end
    case (word)
      REG_PTP_CTRL: return ctrl_word();
      REG_PTP_TRIM: return 32'(trim);
      REG_PTP_TIME_FRAC: return frac_store;
      REG_PAIR_STATUS: return status_word();
      REG_PAIR_FRAC: return {16'h0, pair_frac};
      default: return '0;
    endcase
  endfunction

  static function logic [31:0] mask_of(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Host write on the register path in clock x, after settle(x). Returns the
  // strobe clock of a PTP load or step, or 0.
  function longint unsigned write(logic [11:0] word, logic [31:0] data, logic [3:0] strb,
                                  longint unsigned x);
    logic [63:0] value;
    logic [ 7:0] wstrb;
    bit          new_owner;
    if (!ptp_en) return 0;

    // Stage low words of the PTP set, pass whole groups with the high word
    if (is_ptp_reg64(word[11:3])) begin
      if (!word[2]) begin
        stage_valid = 1'b1;
        stage_group = word[11:3];
        stage_data  = data;
        stage_strb  = strb;
        return 0;
      end
      if (stage_valid && stage_group == word[11:3]) begin
        value = {data, stage_data};
        wstrb = {strb, stage_strb};
        stage_valid = 1'b0;
      end else begin
        value = {data, 32'h0};
        wstrb = {strb, 4'h0};
      end
      value &= {mask_of(wstrb[7:4]), mask_of(wstrb[3:0])};
      if (strb == 0) return 0;
      if (word == REG_PTP_LOAD_HI) return counter.host_load(x, value);
      if (word == REG_PTP_STEP_HI) return counter.host_step(x, value);
      return 0;
    end

    case (word)
      REG_PTP_CTRL: begin
        if (strb[0]) latch_ptp = data[1:0] & latch_mask();
        if (strb[1]) begin
          new_owner = data[8];
          owner_clock.push_back(x + 1);
          owner_value.push_back(new_owner);
        end
      end
      REG_PTP_TRIM: begin
        if (strb != 0) begin
          trim = saturate(data & mask_of(strb));
          counter.present_trim(x, trim);
        end
      end
      REG_PAIR_ARM: if (strb[0]) add_arm(x, 1'b0, data[0]);
      default: ;
    endcase
    return 0;
  endfunction

  // Datagram byte at 0x444 whose strobe is sampled at edge n in an open
  // frame. Returns 1 when the byte is staged, 0 when it counts as ignored.
  function bit datagram_arm_byte(logic [7:0] data, longint unsigned n);
    if (!ptp_en || !owner_at(n)) return 1'b0;
    dg_staged = 1'b1;
    dg_staged_mode = data[0];
    return 1'b1;
  endfunction

  // Frame end sampled at edge n; a good one commits the staged arm
  function void datagram_frame_end(bit ok, longint unsigned n);
    if (ok && dg_staged) add_arm(n + DG_ARM_ACT, 1'b1, dg_staged_mode);
    dg_staged = 1'b0;
  endfunction

  // Aborted frame: the staged arm is gone
  function void datagram_abort();
    dg_staged = 1'b0;
  endfunction

endclass
