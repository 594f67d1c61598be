// Otley-DC drift servo and monitor model

// Inputs of the monitor in one clock
typedef struct {
  bit          tdiff_valid;
  logic [31:0] tdiff;
  bit          step;
  bit          servo_en;
  bit          reference;
  bit          reg_wr;
  logic [11:0] reg_addr;
  logic [63:0] reg_wdata;
  logic [7:0]  reg_wstrb;
} odc_servo_in_t;

// Outputs of one clock: the presented trim and the interrupt pulses
typedef struct {
  int signed trim;
  bit        irq_lock;
  bit        irq_phase;
  bit        irq_freq;
  bit        irq_ref_lost;
} odc_servo_out_t;

// Servo loop values kept between updates
typedef struct {
  longint trim;
  longint integrator;
  int     windup;
} odc_servo_loop_t;

class odc_servo_model;

  typedef enum logic [1:0] {
    FREE_RUN = 2'd0,
    ACQUIRE  = 2'd1,
    TRACK    = 2'd2,
    HOLDOVER = 2'd3
  } state_e;

  // A trim write in flight, from its decision clock to the clock it is presented
  typedef struct {
    longint unsigned decide;
    bit              move;
    bit              discarded;
    odc_servo_loop_t result;
  } write_t;

  // A trim write decided in one clock, which reads its registers in the next
  typedef struct {
    bit          valid;
    bit          move;
    bit          track;
    bit          preset;
    logic [31:0] e;
  } start_t;

  // Shifted values saturate to the 23-bit signed range
  localparam longint SAT_MAX = 4_194_303;
  localparam longint SAT_MIN = -4_194_304;
  localparam int WRITE_DELAY = SERVO_LATENCY - 1;
  localparam int FREQ_CHECK_DELAY = SERVO_LATENCY;
  localparam int RESET_INTERVAL = 16_667;

  // Register reset values
  localparam logic [31:0] GAIN_RESET = 32'h0208_0409;
  localparam logic [21:0] CLAMP_RESET = 22'd4_026_531;
  localparam logic [22:0] SLEW_ACQ_RESET = 23'd161_000;
  localparam logic [22:0] SLEW_TRACK_RESET = 23'd8_000;
  localparam logic [15:0] LOCK_THRESH_RESET = 16'd512;
  localparam logic [23:0] UNLOCK_THRESH_RESET = 24'd25_600;
  localparam logic [7:0] LOCK_COUNT_RESET = 8'd16;
  localparam logic [23:0] REF_TIMEOUT_RESET = 24'h10_0000;
  localparam logic [23:0] FREERUN_INTERVAL_RESET = 24'd16_667;
  localparam logic [31:0] PHASE_ALARM_RESET = 32'hFFFF_FFFF;
  localparam logic [21:0] FREQ_ALARM_RESET = 22'd4_026_531;

  bit                     holdover_en;

  // Registers
  state_e                 state;
  logic            [ 3:0] sticky;
  logic            [22:0] host_trim;
  logic            [31:0] servo_gain;
  logic            [21:0] trim_clamp;
  logic            [22:0] slew_acq;
  logic            [22:0] slew_track;
  logic            [15:0] lock_thresh;
  logic            [23:0] unlock_thresh;
  logic            [ 7:0] lock_count;
  logic            [23:0] ref_timeout;
  logic            [23:0] freerun_interval;
  logic            [31:0] phase_alarm;
  logic            [21:0] freq_alarm;

  // Monitor state
  longint unsigned        now;
  int unsigned            count;
  longint unsigned        lost_at;
  longint unsigned        move_due;
  bit                     preset_pending;
  bit                     diff_seen;
  bit                     diff_with_step;
  logic            [31:0] diff_value;
  longint unsigned        last_update;
  bit                     update_running;

  // Servo state: committed loop values, a write about to start, writes in
  // flight and frequency checks
  odc_servo_loop_t        loop;
  start_t                 starting;
  write_t                 writes                             [$];
  longint unsigned        freq_check_at                      [$];
  longint                 freq_check_abs                     [$];
  bit                     discarded_update[longint unsigned];
  bit              [ 3:0] pulses;

  // Trim last handed to the time base
  int signed              trim_presented;

  // Events seen, for the tests
  int unsigned            updates;
  int unsigned            moves;
  int unsigned            dropped;

  // Sticky bits of SERVO_STATUS[7:4]
  localparam int PHASE = 0;
  localparam int FREQ = 1;
  localparam int REF_LOST = 2;
  localparam int DROPPED = 3;

  function new(bit holdover_en);
    this.holdover_en = holdover_en;
    reset(0);
  endfunction

  // The first clock after reset is first_clock
  function void reset(longint unsigned first_clock);
    state = FREE_RUN;
    sticky = '0;
    host_trim = '0;
    servo_gain = GAIN_RESET;
    trim_clamp = CLAMP_RESET;
    slew_acq = SLEW_ACQ_RESET;
    slew_track = SLEW_TRACK_RESET;
    lock_thresh = LOCK_THRESH_RESET;
    unlock_thresh = UNLOCK_THRESH_RESET;
    lock_count = LOCK_COUNT_RESET;
    ref_timeout = REF_TIMEOUT_RESET;
    freerun_interval = FREERUN_INTERVAL_RESET;
    phase_alarm = PHASE_ALARM_RESET;
    freq_alarm = FREQ_ALARM_RESET;
    now = first_clock;
    count = 0;
    lost_at = 0;
    move_due = first_clock - 1 + RESET_INTERVAL;
    preset_pending = 1'b0;
    diff_seen = 1'b0;
    diff_with_step = 1'b0;
    diff_value = '0;
    last_update = 0;
    update_running = 1'b0;
    loop = '{default: 0};
    starting = '{default: 0};
    writes.delete();
    freq_check_at.delete();
    freq_check_abs.delete();
    pulses = '0;
    trim_presented = 0;
    updates = 0;
    moves = 0;
    dropped = 0;
    discarded_update.delete();
  endfunction

  // Servo arithmetic

  static function longint clamp_to(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  static function longint sat(longint value);
    return clamp_to(value, SAT_MIN, SAT_MAX);
  endfunction

  // x * 2^n for n >= 0, floor(x / 2^-n) for n < 0, saturated
  static function longint shift(longint x, logic [4:0] amount);
    int n;
    n = int'($signed(amount));
    if (n >= 0) return sat(x * (64'sd1 <<< n));
    return sat(x >>> (-n));
  endfunction

  static function longint clamp_of(logic [21:0] trim_clamp_value);
    return (longint'(trim_clamp_value) < TRIM_CLAMP_MAX) ? longint'(trim_clamp_value) :
        longint'(TRIM_CLAMP_MAX);
  endfunction

  // One update from e, with the trim in force and the stored loop values
  static function odc_servo_loop_t update(longint e, logic [4:0] p, logic [4:0] i, longint slew,
                                          longint clamp_value, odc_servo_loop_t prior, bit preset);
    odc_servo_loop_t after;
    longint p_term;
    longint d_term;
    longint integrator;
    longint u;
    int windup;
    bit hold;
    integrator = preset ? -prior.trim : prior.integrator;
    windup = preset ? 0 : prior.windup;
    p_term = shift(e, p);
    d_term = shift(e, i);
    hold = (windup == 1 && d_term < 0) || (windup == -1 && d_term > 0);
    after.integrator = clamp_to(integrator + (hold ? 0 : d_term), -clamp_value, clamp_value);
    u = -(p_term + after.integrator);
    after.windup = (u > clamp_value) ? 1 : ((u < -clamp_value) ? -1 : 0);
    after.trim =
        clamp_to(clamp_to(u, -clamp_value, clamp_value), prior.trim - slew, prior.trim + slew);
    return after;
  endfunction

  // One free-run move toward the host trim
  static function odc_servo_loop_t move(longint host, longint slew, longint clamp_value,
                                        odc_servo_loop_t prior);
    odc_servo_loop_t after;
    after = prior;
    after.trim =
        clamp_to(clamp_to(host, -clamp_value, clamp_value), prior.trim - slew, prior.trim + slew);
    return after;
  endfunction

  // Registers

  function logic [31:0] reg_value(logic [11:0] word);
    case (word)
      REG_SERVO_STATUS: return {24'b0, sticky, 2'b00, 2'(state)};
      REG_HOST_TRIM: return {{9{host_trim[22]}}, host_trim};
      REG_SERVO_GAIN: return servo_gain;
      REG_TRIM_CLAMP: return {10'b0, trim_clamp};
      REG_SLEW_ACQ: return {9'b0, slew_acq};
      REG_SLEW_TRACK: return {9'b0, slew_track};
      REG_LOCK_THRESH: return {16'b0, lock_thresh};
      REG_UNLOCK_THRESH: return {8'b0, unlock_thresh};
      REG_LOCK_COUNT: return {24'b0, lock_count};
      REG_REF_TIMEOUT: return {8'b0, ref_timeout};
      REG_FREERUN_INTERVAL: return {8'b0, freerun_interval};
      REG_PHASE_ALARM: return phase_alarm;
      REG_FREQ_ALARM: return {10'b0, freq_alarm};
      default: return '0;
    endcase
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // Write of one word; SERVO_STATUS returns the bits it clears
  function logic [3:0] write_word(logic [11:0] word, logic [31:0] data, logic [3:0] strb);
    if (strb == '0) return '0;
    case (word)
      REG_SERVO_STATUS: return strb[0] ? data[7:4] : 4'h0;
      REG_HOST_TRIM: host_trim = 23'(merge({9'b0, host_trim}, data, strb));
      REG_SERVO_GAIN: servo_gain = merge(servo_gain, data, strb) & 32'h1F1F_1F1F;
      REG_TRIM_CLAMP: trim_clamp = 22'(merge({10'b0, trim_clamp}, data, strb));
      REG_SLEW_ACQ: slew_acq = 23'(merge({9'b0, slew_acq}, data, strb));
      REG_SLEW_TRACK: slew_track = 23'(merge({9'b0, slew_track}, data, strb));
      REG_LOCK_THRESH: lock_thresh = 16'(merge({16'b0, lock_thresh}, data, strb)) & 16'hFF00;
      REG_UNLOCK_THRESH: unlock_thresh = 24'(merge({8'b0, unlock_thresh}, data, strb)) & 24'hFF_FF00;
      REG_LOCK_COUNT: lock_count = 8'(merge({24'b0, lock_count}, data, strb));
      REG_REF_TIMEOUT: ref_timeout = 24'(merge({8'b0, ref_timeout}, data, strb));
      REG_FREERUN_INTERVAL: freerun_interval = 24'(merge({8'b0, freerun_interval}, data, strb));
      REG_PHASE_ALARM: phase_alarm = merge(phase_alarm, data, strb) | 32'hFF;
      REG_FREQ_ALARM: freq_alarm = 22'(merge({10'b0, freq_alarm}, data, strb));
      default: ;
    endcase
    return '0;
  endfunction

  // Monitor helpers

  function longint clamp_now();
    return clamp_of(trim_clamp);
  endfunction

  function longint interval();
    return (freerun_interval < FREERUN_MIN) ? FREERUN_MIN : longint'(freerun_interval);
  endfunction

  function longint timeout();
    return (ref_timeout == 0) ? 1 : longint'(ref_timeout);
  endfunction

  static function longint magnitude(logic [31:0] e);
    longint value;
    value = longint'($signed(e));
    return value < 0 ? -value : value;
  endfunction

  // Loop values as the next write will find them, with every write in flight
  // that is not discarded
  function odc_servo_loop_t loop_ahead();
    odc_servo_loop_t value;
    value = loop;
    foreach (writes[k]) if (!writes[k].discarded) value = writes[k].result;
    return value;
  endfunction

  // Discard every write that would be presented in clock d + 2 or later
  function void flush(longint unsigned d, inout logic [3:0] set_bits);
    foreach (writes[k]) begin
      if (!writes[k].discarded && writes[k].decide + WRITE_DELAY >= d + 2) begin
        writes[k].discarded = 1'b1;
        if (!writes[k].move) begin
          set_bits[DROPPED] = 1'b1;
          update_running = 1'b0;
          discarded_update[writes[k].decide] = 1'b1;
          dropped++;
        end
      end
    end
  endfunction

  function void enter_free_run(longint unsigned d);
    move_due = d + interval();
  endfunction

  // Start the trim write decided in clock d, in clock d + 1 with the
  // registers and the trim in force in that clock
  function void start_write(longint unsigned d);
    write_t item;
    item.decide = d;
    item.move = starting.move;
    item.discarded = 1'b0;
    if (starting.move)
      item.result = move(longint'($signed(host_trim)), slew_acq, clamp_now(), loop_ahead());
    else if (starting.track)
      item.result = update(longint'($signed(starting.e)), servo_gain[20:16], servo_gain[28:24],
                           slew_track, clamp_now(), loop_ahead(), starting.preset);
    else
      item.result = update(longint'($signed(starting.e)), servo_gain[4:0], servo_gain[12:8],
                           slew_acq, clamp_now(), loop_ahead(), starting.preset);
    writes.push_back(item);
    if (!starting.move) begin
      freq_check_at.push_back(d + FREQ_CHECK_DELAY);
      freq_check_abs.push_back(item.result.trim < 0 ? -item.result.trim : item.result.trim);
    end
    starting.valid = 1'b0;
  endfunction

  // Decision of clock d
  function void decide(odc_servo_in_t in, inout logic [3:0] set_bits,
                       inout logic [3:0] next_pulses);
    state_e          prior;
    bit              applied;
    bit              changed;
    longint          e_abs;
    bit              preset;
    longint unsigned d;
    d = now;
    prior = state;
    applied = 1'b0;

    if (!in.servo_en || in.reference) begin
      // Free-run from any state
      state = FREE_RUN;
      if (prior != FREE_RUN) begin
        flush(d, set_bits);
        enter_free_run(d);
      end
      preset_pending = 1'b0;
    end else if (in.step) begin
      // Step: acquire, and a difference of this clock is stale
      if (diff_seen) begin
        set_bits[DROPPED] = 1'b1;
        dropped++;
      end
      flush(d, set_bits);
      if (prior == FREE_RUN || prior == HOLDOVER) preset_pending = 1'b1;
      state   = ACQUIRE;
      count   = 0;
      lost_at = d + timeout();
    end else begin
      // A difference that came with a step strobe was computed before the step
      if (diff_seen) begin
        if (diff_with_step || (update_running && d - last_update < SERVO_SPACING)) begin
          set_bits[DROPPED] = 1'b1;
          dropped++;
        end else begin
          applied = 1'b1;
        end
      end
      if (applied) begin
        e_abs  = magnitude(diff_value);
        preset = preset_pending;
        case (prior)
          FREE_RUN, HOLDOVER: begin
            state  = ACQUIRE;
            count  = 0;
            preset = 1'b1;
          end
          ACQUIRE: begin
            if (e_abs < longint'(lock_thresh)) begin
              if (longint'(count) + 1 >= longint'(lock_count)) begin
                state = TRACK;
                count = 0;
              end else begin
                count++;
              end
            end else begin
              count = 0;
            end
          end
          default: begin
            if (e_abs > longint'(unlock_thresh)) state = ACQUIRE;
            count = 0;
          end
        endcase
        if (state != prior) flush(d, set_bits);
        preset_pending = 1'b0;
        lost_at = d + timeout();

        // Update with the gains and slew limit of the new state, read in the
        // next clock
        starting = '{valid: 1'b1, move: 1'b0, track: state == TRACK, preset: preset, e: diff_value};
        last_update = d;
        update_running = 1'b1;
        updates++;
        if (e_abs > longint'(phase_alarm)) begin
          set_bits[PHASE] = 1'b1;
          next_pulses[1]  = 1'b1;
        end
      end else if ((state == ACQUIRE || state == TRACK) && d == lost_at) begin
        // Reference lost
        state = holdover_en ? HOLDOVER : FREE_RUN;
        flush(d, set_bits);
        if (state == FREE_RUN) enter_free_run(d);
        set_bits[REF_LOST] = 1'b1;
        next_pulses[3] = 1'b1;
      end
    end

    // Free-run move when due and still in free-run
    if (prior == FREE_RUN && state == FREE_RUN && d == move_due) begin
      starting = '{valid: 1'b1, move: 1'b1, track: 1'b0, preset: 1'b0, e: '0};
      move_due = d + interval();
      moves++;
    end

    changed = (prior == TRACK) != (state == TRACK);
    if (changed) next_pulses[0] = 1'b1;
  endfunction

  // One clock: outputs of the clock, then the decision and the state at its end
  function void clock(odc_servo_in_t in, output odc_servo_out_t out);
    logic [3:0] set_bits;
    logic [3:0] clear_bits;
    logic [3:0] next_pulses;

    // Present a write whose clock has come
    while (writes.size() != 0 && writes[0].decide + WRITE_DELAY <= now) begin
      if (!writes[0].discarded) loop = writes[0].result;
      if (!writes[0].move && !writes[0].discarded && writes[0].decide == last_update)
        update_running = 1'b0;
      void'(writes.pop_front());
    end
    out.trim = int'(loop.trim);
    out.irq_lock = pulses[0];
    out.irq_phase = pulses[1];
    out.irq_freq = pulses[2];
    out.irq_ref_lost = pulses[3];

    // Start the write decided in the previous clock
    if (starting.valid) start_write(now - 1);

    // Decide
    set_bits = '0;
    next_pulses = '0;
    decide(in, set_bits, next_pulses);

    // Frequency alarm one clock after an update's trim is presented; a
    // discarded update has none
    while (freq_check_at.size() != 0 && freq_check_at[0] <= now) begin
      if (freq_check_at[0] == now && freq_check_abs[0] > longint'(freq_alarm) &&
          !discarded_update.exists(
              now - FREQ_CHECK_DELAY
          )) begin
        set_bits[FREQ] = 1'b1;
        next_pulses[2] = 1'b1;
      end
      void'(freq_check_at.pop_front());
      void'(freq_check_abs.pop_front());
    end

    // Register write at the end of the clock; a set bit wins over its clear
    clear_bits = '0;
    if (in.reg_wr) begin
      clear_bits |= write_word({in.reg_addr[11:3], 3'b000}, in.reg_wdata[31:0], in.reg_wstrb[3:0]);
      clear_bits |= write_word({in.reg_addr[11:3], 3'b100}, in.reg_wdata[63:32], in.reg_wstrb[7:4]);
    end
    sticky = (sticky & ~clear_bits) | set_bits;

    // The difference of this clock is decided in the next one
    diff_seen = in.tdiff_valid;
    diff_with_step = in.step;
    diff_value = in.tdiff;
    pulses = next_pulses;
    now++;
  endfunction

endclass
