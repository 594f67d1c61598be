// Otley-DC SYNC model

// Time of each clock edge, piecewise from anchors
class odc_sync_timeline;
  typedef struct {
    longint unsigned edge_num;
    logic [95:0]     value;
    logic [95:0]     increment;
  } anchor_t;

  protected anchor_t anchors[$];

  function new();
    anchors.delete();
  endfunction

  // Return the increment of one tick with a trim in 2^-32 ns
  static function logic [95:0] tick(int signed trim = 0);
    logic [95:0] inc;
    inc = {64'd1, NOMINAL_FRAC};
    inc = inc + {{64{trim[31]}}, trim};
    return inc;
  endfunction

  // Set time(edge_num) and the increment from it on, dropping later anchors
  function void anchor(longint unsigned edge_num, logic [95:0] value, int signed trim = 0);
    anchor_t a;
    while (anchors.size() != 0 && anchors[$].edge_num >= edge_num) void'(anchors.pop_back());
    a.edge_num = edge_num;
    a.value = value;
    a.increment = tick(trim);
    anchors.push_back(a);
  endfunction

  // Step by delta ns landing at edge_num: time(edge_num) = time(edge_num - 1) + tick + delta
  function void step_at(longint unsigned edge_num, logic signed [63:0] delta);
    logic [95:0] previous;
    previous = at(edge_num - 1);
    anchor(edge_num, previous + tick() + {delta, 32'h0});
  endfunction

  // Load landing at edge_num: time(edge_num) = value with a zero fraction
  function void load_at(longint unsigned edge_num, logic [63:0] value_ns);
    anchor(edge_num, {value_ns, 32'h0});
  endfunction

  // Return time(edge_num) as 64-bit ns and 32-bit fraction
  function logic [95:0] at(longint unsigned edge_num);
    int i;
    if (anchors.size() == 0) return 'x;
    i = anchors.size() - 1;
    while (i > 0 && anchors[i].edge_num > edge_num) i--;
    if (anchors[i].edge_num > edge_num)
      return anchors[i].value - 96'(anchors[i].edge_num - edge_num) * anchors[i].increment;
    return anchors[i].value + 96'(edge_num - anchors[i].edge_num) * anchors[i].increment;
  endfunction

  // Return the first edge from a start edge on whose time is at least t
  function longint unsigned first_at_least(logic [95:0] t, longint unsigned from_edge);
    longint unsigned n;
    logic signed [95:0] gap;
    n = from_edge;
    gap = $signed(t - at(n));

    // Jump close in whole ticks of 1.875 ns, then walk
    if (gap > 96'sd0 && gap[95:32] > 8) n = n + longint'((gap[95:32] * 8) / 15) - 2;
    while ($signed(at(n) - t) < 0) n++;
    while (n > from_edge && $signed(at(n - 1) - t) >= 0) n--;
    return n;
  endfunction
endclass

// One change of a SYNC output: level after the change, the edge and the code
typedef struct {
  bit              level;
  longint unsigned edge_num;
  logic [3:0]      fine;
  bit              fine_known;
  bit              placed;
  logic [63:0]     target;
  int signed       err_before;
} odc_sync_change_t;

// Value of SYNC0_NEXT or SYNC1_NEXT from a clock on
typedef enum int {
  NEXT_START,
  NEXT_TARGET0,
  NEXT_BASE,
  NEXT_TARGET1
} odc_sync_next_kind_e;

typedef struct {
  longint unsigned     from_edge;
  logic [63:0]         value;
  odc_sync_next_kind_e kind;
} odc_sync_next_t;

// One SYNC job on the sequencer
typedef struct {
  int              output_index;
  longint unsigned request;
  longint unsigned grant;
} odc_sync_job_t;

// Transaction-level SYNC generator
class odc_sync_model;

  // Build
  bit               fine_en;
  bit               sync1_en;
  odc_sync_timeline timeline;

  // Shadow registers
  logic [63:0]      start_shadow;
  logic [31:0]      cycle_shadow;
  logic [17:0]      width_shadow;
  logic [31:0]      shift_shadow;
  logic [15:0]      div_shadow;
  logic [1:0]       mode_stored;

  // Active set
  logic [31:0]      cycle_active;
  logic [17:0]      width_active;
  logic [31:0]      shift_active;
  logic [15:0]      div_active;
  logic [1:0]       mode_active;

  // Sticky status
  bit               start_late;
  bit               cfg_err;
  bit               late[2];
  bit               overrun[2];
  bit               update_pending;
  bit               late1_open;
  bit               checked_late[2];
  bit               requested[2];

  // LATE1 of a late SYNC1 check shows when its last result comes, unless an
  // activation passes its check in that clock or before
  longint unsigned  late1_due;
  longint unsigned  update_edge;
  longint unsigned  update_last_edge;

  // Clocks in which a late SYNC0 target may stop the output, which the ports
  // do not show, and the UPDATE writes that fall in them
  longint unsigned  late_from;
  longint unsigned  late_to;
  longint unsigned  late_updates[$];
  bit               pending_open;

  // A step during the activation check sets START_LATE or LATE0, and a start
  // near the guard may be found late or not; the test reads which
  longint unsigned  act_check_end;
  bit               start_or_late0;
  bit               start_free;

  // Interrupt events seen
  int unsigned      rise_events[2];
  int unsigned      err_events;
  int unsigned      overrun_events;

  // Per-output state
  typedef enum int {
    IDLE,
    WAIT_RISE,
    WAIT_FALL
  } phase_e;
  bit               running[2];
  phase_e           phase[2];
  longint unsigned  tail1_from;
  longint unsigned  stop0_clock;
  logic [63:0]      rise_target[2];
  logic [63:0]      fall_target[2];
  logic [63:0]      next_target[2];
  logic [17:0]      rise_width[2];
  logic [17:0]      next_width0;
  logic [17:0]      sync1_pending_width;
  bit               level[2];
  longint unsigned  armed_from[2];
  int signed        err_rise[2];
  int signed        err_fall[2];
  longint unsigned  number0;
  logic [63:0]      sync1_bases[$];
  bit               sync1_pending;
  logic [63:0]      sync1_pending_target;
  longint unsigned  last_hit[2];
  longint unsigned  last_rise_hit[2];
  logic [63:0]      next_reg[2];

  // SYNC0_NEXT and SYNC1_NEXT by clock, and the SYNC jobs on the sequencer
  odc_sync_next_t   next_log[2][$];
  bit               next_exact;
  string            next_inexact_why;
  int               last_granted;
  longint unsigned  seq_free;
  longint unsigned  last_request;
  longint unsigned  activation_edge;
  longint unsigned  activation_grant1;
  longint unsigned  base_shown[$];
  odc_sync_job_t    jobs[$];

  // Expected changes, the level after those already taken, and the edge processed so far
  odc_sync_change_t changes[2][$];
  bit               taken_level[2];
  longint unsigned  done_edge;

  // Decisions that the specification leaves open near a boundary
  int unsigned      ambiguous;
  string            ambiguous_what[$];

  function new(bit fine_en, bit sync1_en, odc_sync_timeline timeline);
    this.fine_en = fine_en;
    this.sync1_en = sync1_en;
    this.timeline = timeline;
    ambiguous = 0;
    ambiguous_what.delete();
    reset(0);
  endfunction

  // Reset is first sampled low at edge_num: both outputs are low after it
  function void reset_assert(longint unsigned edge_num);
    advance(edge_num - 1);
    for (int n = 0; n < 2; n++) begin
      void'(drop_from(n, edge_num));
      if (level[n]) push_change(n, 1'b0, edge_num, 4'd0, 1'b1);
    end
  endfunction

  // Reset ends: edge_num ends the first clock after reset
  function void reset(longint unsigned edge_num);
    start_shadow = '0;
    cycle_shadow = '0;
    width_shadow = '0;
    shift_shadow = '0;
    div_shadow = 16'd1;
    mode_stored = '0;
    cycle_active = '0;
    width_active = '0;
    shift_active = '0;
    div_active = 16'd1;
    mode_active = '0;
    start_late = 1'b0;
    cfg_err = 1'b0;
    update_pending = 1'b0;
    late1_open = 1'b0;
    late1_due = 0;
    update_edge = 0;
    update_last_edge = 0;
    late_from = 0;
    late_to = 0;
    late_updates.delete();
    pending_open = 1'b0;
    next_exact = 1'b1;
    next_inexact_why = "";
    last_granted = -1;
    seq_free = 0;
    last_request = 0;
    activation_edge = 0;
    activation_grant1 = 0;
    base_shown.delete();
    act_check_end = 0;
    start_or_late0 = 1'b0;
    start_free = 1'b0;
    next_width0 = '0;
    sync1_pending_width = '0;
    err_events = 0;
    overrun_events = 0;
    number0 = 0;
    sync1_bases.delete();
    sync1_pending = 1'b0;
    tail1_from = 0;
    stop0_clock = 0;
    for (int n = 0; n < 2; n++) begin
      last_hit[n] = 0;
      last_rise_hit[n] = 0;
      next_log[n].delete();
      late[n] = 1'b0;
      overrun[n] = 1'b0;
      rise_events[n] = 0;
      running[n] = 1'b0;
      phase[n] = IDLE;
      rise_target[n] = '0;
      fall_target[n] = '0;
      next_target[n] = '0;
      rise_width[n] = '0;
      next_reg[n] = '0;
      armed_from[n] = edge_num;
      err_rise[n] = 0;
      err_fall[n] = 0;
      level[n] = 1'b0;
      taken_level[n] = changes[n].size() != 0 ? taken_level[n] : 1'b0;
    end
    done_edge = edge_num;
  endfunction

  function void note_ambiguous(string what);
    ambiguous++;
    ambiguous_what.push_back(what);
  endfunction

  // Mode values
  localparam logic [1:0] MODE_CYCLIC = 2'd0;
  localparam logic [1:0] MODE_SINGLE = 2'd1;
  localparam logic [1:0] MODE_ACK = 2'd2;

  // SYNC1 margin of the guard plus the sequencer budget after a SYNC0 target
  localparam longint SYNC1_MARGIN_NS = longint'(SYNC_GUARD_NS) + 96;

  // Configuration check of the specification's refused configurations
  function bit config_ok(logic [1:0] mode, logic [31:0] cycle, logic [17:0] width,
                         logic [31:0] shift, logic [15:0] div, bit with_sync1);
    longint w;
    w = (mode == MODE_ACK) ? 8 : longint'(width);
    if (mode == 2'd3) return 1'b0;
    if (mode != MODE_ACK && width < 8) return 1'b0;
    if (mode != MODE_SINGLE && longint'(cycle) < w + 256) return 1'b0;
    if (with_sync1) begin
      if (div == 0) return 1'b0;
      if (mode != MODE_SINGLE && longint'(cycle) < w + longint'(shift) + SYNC1_MARGIN_NS)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Late check of a target against a request raised between two edges
  function bit is_late(int n, logic [63:0] target, longint unsigned first_edge,
                       longint unsigned last_edge, string what);
    logic [95:0] early_d;
    logic [95:0] late_d;
    bit          late_early;
    bit          late_late;
    early_d = timeline.at(first_edge);
    late_d = timeline.at(last_edge);
    late_early = $signed({target, 8'h00} - {early_d[95:32], early_d[31:24]}) <
                 $signed(72'(SYNC_GUARD_NS) << 8);
    late_late = $signed({target, 8'h00} - {late_d[95:32], late_d[31:24]}) <
                $signed(72'(SYNC_GUARD_NS) << 8);

    // The activation check may go either way; the test reads which
    if (late_early != late_late && what == "activation" && n == 0) begin
      start_free = 1'b1;
      return 1'b0;
    end
    if (late_early != late_late)
      note_ambiguous($sformatf("%s: SYNC%0d target %0d ns is at the guard boundary", what, n,
                               target));
    return late_early;
  endfunction

  // Push an expected change, replacing nothing
  protected function void push_change(int n, bit new_level, longint unsigned edge_num,
                                      logic [3:0] fine, bit fine_known,
                                      bit placed = 1'b0, logic [63:0] target = '0,
                                      int signed err_before = 0);
    odc_sync_change_t c;
    c.err_before = err_before;
    c.level = new_level;
    c.edge_num = edge_num;
    c.fine = fine;
    c.fine_known = fine_known;
    c.placed = placed;
    c.target = target;
    changes[n].push_back(c);
    level[n] = new_level;
  endfunction

  // Hand the oldest expected change to the comparison
  function odc_sync_change_t take_change(int n);
    odc_sync_change_t c;
    c = changes[n].pop_front();
    taken_level[n] = c.level;
    return c;
  endfunction

  // Level in the clock that ends at edge_num, from the expected changes
  function bit level_in_clock(int n, longint unsigned edge_num);
    for (int i = changes[n].size() - 1; i >= 0; i--)
      if (changes[n][i].edge_num < edge_num) return changes[n][i].level;
    return taken_level[n];
  endfunction

  // Drop changes planned at or after an edge, and return how many went
  protected function int drop_from(int n, longint unsigned edge_num);
    int dropped;
    dropped = 0;
    while (changes[n].size() != 0 && changes[n][$].edge_num >= edge_num) begin
      level[n] = !changes[n][$].level;
      void'(changes[n].pop_back());
      dropped++;
    end
    return dropped;
  endfunction

  // Hit clock of an armed target: the edge that ends the first clock that hits
  function longint unsigned hit_edge(logic [63:0] target, longint unsigned from_edge);
    logic [95:0] x;
    x = {target, 32'h0};
    if (!fine_en) return timeline.first_at_least(x, from_edge);

    // One tick early: t > X - 960 units of 2^-8 ns
    return timeline.first_at_least(x - (96'd960 << 24) + 96'd1, from_edge);
  endfunction

  // Place an edge from its hit clock with the error of the previous edge of its kind
  function void place(logic [63:0] target, longint unsigned hit, inout int signed err,
                      output longint unsigned change_edge, output logic [3:0] fine);
    logic signed [95:0] distance;
    longint             p;
    longint             g;
    longint             q;
    bit                 up;
    longint             i;
    if (!fine_en) begin
      change_edge = hit;
      fine = 4'd0;
      return;
    end
    distance = $signed({target, 32'h0} - timeline.at(hit));
    p = longint'(distance >>> 24) - 450;
    g = (p >= 0) ? p / 30 : -((-p + 29) / 30);
    q = p - 30 * g;
    up = (g == 0) || (err + q > 15);
    i = g - 1 + (up ? 1 : 0);
    err = up ? int'(30 - q) : int'(-q);
    if (p < 29 || p > 509) note_ambiguous($sformatf("placement value %0d outside 29..509", p));
    if (i < 16) begin
      change_edge = hit + 1;
      fine = 4'(i);
    end else begin
      change_edge = hit + 2;
      fine = 4'd0;
    end
  endfunction

  // Sequencer

  // Grant a SYNC job of five operations, with the sequencer busy only with SYNC jobs
  protected function longint unsigned grant_job(int n, longint unsigned request);
    odc_sync_job_t job;
    if (request < last_request) mark_inexact("SYNC jobs requested out of order");
    job.output_index = n;
    job.request = request;
    job.grant = (request > seq_free) ? request : seq_free;
    jobs.push_back(job);
    seq_free = job.grant + 5;
    last_granted = n;
    last_request = request;
    return job.grant;
  endfunction

  // A stop in clock c raises no request from the next clock on
  protected function void drop_jobs_after(longint unsigned c);
    while (jobs.size() != 0 && jobs[$].request > c) begin
      if (jobs[$].request <= c + 1) mark_inexact("request in the clock after a stop");
      void'(jobs.pop_back());
    end
    seq_free = jobs.size() != 0 ? jobs[$].grant + 5 : 0;
    last_granted = jobs.size() != 0 ? jobs[$].output_index : -1;
    last_request = jobs.size() != 0 ? jobs[$].request : 0;
    if (jobs.size() > 64) jobs = jobs[jobs.size()-8:$];
  endfunction

  // SYNC0_NEXT and SYNC1_NEXT

  function void mark_inexact(string why);
    if (next_exact) next_inexact_why = why;
    next_exact = 1'b0;
  endfunction

  protected function void next_push(int n, longint unsigned from_edge, logic [63:0] value,
                                    odc_sync_next_kind_e kind);
    odc_sync_next_t item;
    item.from_edge = from_edge;
    item.value = value;
    item.kind = kind;
    next_log[n].push_back(item);
    if (next_log[n].size() > 64) void'(next_log[n].pop_front());
  endfunction

  // A stopped output keeps the value from before a computation still running
  protected function void next_cut(int n, longint unsigned c);
    while (next_log[n].size() != 0 && next_log[n][$].from_edge > c) begin
      if (next_log[n][$].from_edge <= c + 1) mark_inexact("register change in the clock of a stop");
      void'(next_log[n].pop_back());
    end
  endfunction

  // Value of SYNC0_NEXT (n = 0) or SYNC1_NEXT in clock edge_num
  function logic [63:0] next_at(int n, longint unsigned edge_num);
    logic [63:0]     value;
    longint unsigned best;
    value = '0;
    best = 0;
    for (int i = 0; i < next_log[n].size(); i++) begin
      if (next_log[n][i].from_edge <= edge_num && next_log[n][i].from_edge >= best) begin
        best = next_log[n][i].from_edge;
        value = next_log[n][i].value;
      end
    end
    return value;
  endfunction

  // Targets beyond the window are checked again at times the model does not follow
  protected function void note_window(logic [63:0] target, longint unsigned edge_num);
    logic        [95:0] now;
    logic signed [63:0] ahead;
    now = timeline.at(edge_num);
    ahead = $signed(target - now[95:32]);
    if (ahead >= 64'sd262144) mark_inexact("target beyond the window");
  endfunction

  // SYNC1 takes the next base once its previous target has fired
  protected function void sync1_offer(longint unsigned from_edge);
    logic [63:0] target;
    logic [63:0]     base;
    longint unsigned shown;
    longint unsigned load;
    longint unsigned grant;
    if (!running[1] || sync1_bases.size() == 0 || sync1_pending || phase[1] == WAIT_RISE) return;
    base = sync1_bases.pop_front();
    shown = base_shown.pop_front();
    target = base + {32'h0, shift_active};
    next_reg[1] = target;

    // Load the base, then the computed target
    if (activation_edge != 0) begin
      load = activation_edge;
      grant = activation_grant1;
    end else begin
      load = shown + 3;
      if (last_rise_hit[1] + 1 > load) load = last_rise_hit[1] + 1;
      grant = grant_job(1, load + 2);
    end
    next_push(1, load + 1, base, activation_edge != 0 ? NEXT_START : NEXT_BASE);
    next_push(1, grant + 4, target, NEXT_TARGET1);
    note_window(target, load);
    if (phase[1] == IDLE) begin
      rise_target[1] = target;
      rise_width[1] = width_active;
      phase[1] = WAIT_RISE;
      armed_from[1] = from_edge;
    end else begin
      sync1_pending = 1'b1;
      sync1_pending_target = target;
      sync1_pending_width = width_active;
    end
  endfunction

  // SYNC1 after its pulse: the waiting target, or nothing
  protected function void sync1_after_pulse(longint unsigned from_edge);
    if (sync1_pending) begin
      rise_target[1] = sync1_pending_target;
      rise_width[1] = sync1_pending_width;
      sync1_pending = 1'b0;
      phase[1] = WAIT_RISE;
      armed_from[1] = from_edge;
    end else begin
      phase[1] = IDLE;
    end
    sync1_offer(from_edge);
  endfunction

  // Number a new SYNC0 target and hand it to SYNC1 as a base
  protected function void sync0_new_target(logic [63:0] target, longint unsigned from_edge,
                                           longint unsigned shown);
    next_target[0] = target;
    next_width0 = width_active;
    next_reg[0] = target;
    next_push(0, shown, target, activation_edge != 0 ? NEXT_START : NEXT_TARGET0);
    note_window(target, from_edge);
    if (running[1] && div_active != 0 && (number0 % div_active) == 0) begin
      // A base still waiting is replaced by the newer one
      if (!(mode_active == MODE_SINGLE && number0 != 0)) begin
        sync1_bases.delete();
        base_shown.delete();
        sync1_bases.push_back(target);
        base_shown.push_back(shown);
      end
    end
    sync1_offer(from_edge);
  endfunction

  // Arm the SYNC0 compare on the computed target
  protected function void sync0_arm(longint unsigned from_edge);
    rise_target[0] = next_target[0];
    rise_width[0] = next_width0;
    phase[0] = WAIT_RISE;
    armed_from[0] = from_edge;
  endfunction

  // A pending update stays pending after SYNC0 stops, until the next write with ACT0
  protected function void stop_output(int n);
    running[n] = 1'b0;
    phase[n] = IDLE;
    if (n == 1) begin
      tail1_from = 0;
      sync1_bases.delete();
      base_shown.delete();
      sync1_pending = 1'b0;
    end
  endfunction

  // End a single-shot pulse. SYNC0 stops at once. SYNC1 keeps running until
  // the first clock in which SYNC0 has stopped and its output is low.
  protected function void single_end(int n, longint unsigned stop_edge, longint unsigned low_from);
    if (n == 0) begin
      stop_output(0);
      stop0_clock = stop_edge;
    end else begin
      phase[1] = IDLE;
      tail1_from = low_from;
    end
  endfunction

  // Stop a single-shot SYNC1 after its pulse in the clock the block does
  protected function void single_tail(longint unsigned edge_num);
    longint unsigned c;
    if (tail1_from == 0 || running[0]) return;
    c = (tail1_from > stop0_clock + 1) ? tail1_from : stop0_clock + 1;
    for (; c <= edge_num; c++) begin
      if (!level_in_clock(1, c)) begin
        stop_output(1);
        tail1_from = 0;
        return;
      end
    end
  endfunction

  // Process the hit of output n in the clock that ends at edge hit
  protected function void process_hit(int n, longint unsigned hit);
    longint unsigned change_edge;
    logic [3:0]      fine;
    last_hit[n] = hit;
    if (phase[n] == WAIT_RISE) begin
      logic [17:0] width_used;
      bit          overran;
      last_rise_hit[n] = hit;
      width_used = rise_width[n];
      overran = (mode_active == MODE_ACK) && level_in_clock(n, hit);
      if (overran) begin
        overrun[n] = 1'b1;
        overrun_events++;
      end else begin
        int signed err_before;
        err_before = err_rise[n];
        place(rise_target[n], hit, err_rise[n], change_edge, fine);
        push_change(n, 1'b1, change_edge, fine, 1'b1, 1'b1, rise_target[n], err_before);
        rise_events[n]++;
      end

      // Update at the SYNC0 target
      // An UPDATE in the clock of the hit stays pending for the next target
      if (n == 0 && update_pending && update_edge < hit) begin
        update_pending = (update_last_edge == hit);
        update_edge = hit;
        // The pulses at this target keep the active width and shift, so the
        // new cycle must leave room for them too
        if (config_ok(mode_active, cycle_shadow, width_shadow, shift_shadow, div_shadow,
                      running[1]) &&
            config_ok(mode_active, cycle_shadow, width_active, shift_active, div_shadow,
                      running[1])) begin
          cycle_active = cycle_shadow;
          width_active = width_shadow;
          shift_active = shift_shadow;
          div_active = div_shadow;
          number0 = 0;
        end else begin
          cfg_err = 1'b1;
          err_events++;
          number0++;
        end
      end else if (n == 0) begin
        number0++;
      end

      // Pulse end, and the next SYNC0 target computed right after the rise
      if (mode_active != MODE_ACK) begin
        fall_target[n] = rise_target[n] + {46'h0, width_used};
        phase[n] = WAIT_FALL;
        armed_from[n] = hit + 1;
      end else begin
        phase[n] = IDLE;
      end
      if (n == 0 && mode_active != MODE_SINGLE) begin
        if (mode_active == MODE_CYCLIC && cycle_active < 32'(width_used) + 32'd256)
          note_ambiguous("update to a cycle shorter than the pulse that keeps the old width");
        sync0_new_target(rise_target[0] + {32'h0, cycle_active}, hit + 1, grant_job(0, hit + 2) + 4);
      end
      if (mode_active == MODE_ACK) begin
        if (n == 0) sync0_arm(hit + 1);
        else sync1_after_pulse(hit + 1);
      end else if (n == 1) begin
        sync1_offer(hit + 1);
      end
    end else if (phase[n] == WAIT_FALL) begin
      int signed err_before;
      err_before = err_fall[n];
      place(fall_target[n], hit, err_fall[n], change_edge, fine);
      push_change(n, 1'b0, change_edge, fine, 1'b1, 1'b1, fall_target[n], err_before);
      if (mode_active == MODE_SINGLE) single_end(n, hit, hit + 1);
      else if (n == 0) sync0_arm(hit + 1);
      else sync1_after_pulse(hit + 1);
    end
  endfunction

  // Hit clock of the pending target of output n, or zero when nothing is pending
  function longint unsigned next_hit(int n);
    if (!running[n] || phase[n] == IDLE) return 0;
    return hit_edge(phase[n] == WAIT_RISE ? rise_target[n] : fall_target[n], armed_from[n]);
  endfunction

  // True when no hit and no planned change falls between two edges
  function bit quiet(longint unsigned from_edge, longint unsigned to_edge);
    advance(from_edge - 1);
    for (int n = 0; n < 2; n++) begin
      longint unsigned h;
      h = next_hit(n);
      if (h != 0 && h >= from_edge && h <= to_edge) return 1'b0;
      for (int i = 0; i < changes[n].size(); i++)
        if (changes[n][i].edge_num >= from_edge && changes[n][i].edge_num <= to_edge) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Process every hit in clocks that end at or before edge_num
  function void advance(longint unsigned edge_num);
    forever begin
      longint unsigned best;
      int              who;
      who = -1;
      best = 0;
      for (int n = 0; n < 2; n++) begin
        if (running[n] && phase[n] != IDLE) begin
          longint unsigned h;
          h = hit_edge(phase[n] == WAIT_RISE ? rise_target[n] : fall_target[n], armed_from[n]);
          if (h <= edge_num && (who < 0 || h < best)) begin
            best = h;
            who = n;
          end
        end
      end
      if (who < 0) break;
      process_hit(who, best);
    end
    single_tail(edge_num);
    if (late1_due != 0 && edge_num >= late1_due) begin
      late[1] = 1'b1;
      err_events++;
      late1_due = 0;
    end
    if (edge_num > done_edge) done_edge = edge_num;
  endfunction

  // Host write of a SYNC register, on the register path in the clock that ends at edge_num
  function void write(logic [11:0] addr, logic [63:0] data, logic [7:0] strb,
                      longint unsigned edge_num);
    logic [63:0] mask;
    for (int b = 0; b < 8; b++) mask[8*b+:8] = {8{strb[b]}};
    advance(edge_num - 1);
    case ({addr[11:3], 3'b000})
      REG_SYNC0_START_LO: start_shadow = (start_shadow & ~mask) | (data & mask);
      REG_SYNC0_CYCLE: begin
        if (addr[2] == 1'b0) cycle_shadow = (cycle_shadow & ~mask[31:0]) | (data[31:0] & mask[31:0]);
        else width_shadow = 18'((width_shadow & ~mask[49:32]) | (data[49:32] & mask[49:32]));
      end
      REG_SYNC1_SHIFT: begin
        if (!sync1_en) return;
        if (addr[2] == 1'b0) shift_shadow = (shift_shadow & ~mask[31:0]) | (data[31:0] & mask[31:0]);
        else div_shadow = 16'((div_shadow & ~mask[47:32]) | (data[47:32] & mask[47:32]));
      end
      REG_SYNC_CTRL: begin
        if (addr[2] == 1'b0) begin
          logic [31:0] value;
          value = (32'(control_value()) & ~mask[31:0]) | (data[31:0] & mask[31:0]);
          write_control(value, edge_num);
        end else begin
          command(data[63:32] & mask[63:32], edge_num);
        end
      end
      REG_SYNC_STATUS: begin
        if (addr[2] == 1'b0) begin
          logic [31:0] clear;
          clear = data[31:0] & mask[31:0];
          if (clear[8]) start_late = 1'b0;
          if (clear[9]) cfg_err = 1'b0;
          if (clear[10]) late[0] = 1'b0;
          if (clear[8] && clear[10]) start_or_late0 = 1'b0;
          if (clear[11]) begin
            late[1] = 1'b0;
            late1_open = 1'b0;
          end
          if (clear[12]) overrun[0] = 1'b0;
          if (clear[13]) overrun[1] = 1'b0;
        end
      end
      default: ;
    endcase
  endfunction

  // SYNC_CTRL as read
  function logic [31:0] control_value();
    return {28'h0, mode_stored, running[1], running[0]};
  endfunction

  // Status bits the specification fixes; with start_or_late0 exactly one of
  // START_LATE and LATE0 is set, which the test checks itself
  function logic [31:0] status_care();
    logic [31:0] care;
    care = ~32'h0;
    if (late1_open) care[11] = 1'b0;
    if (pending_open || (late_to != 0 && done_edge < late_to)) care[2] = 1'b0;
    if (start_or_late0) begin
      care[8]  = 1'b0;
      care[10] = 1'b0;
    end
    return care;
  endfunction

  // The activation check of a start near the guard went the way the block shows
  function void resolve_start(bit seen_late);
    start_free = 1'b0;
    if (!seen_late) return;
    start_late = 1'b1;
    err_events++;
    late_stop(act_check_end - SEQ_BUDGET, act_check_end + 1);
    stop_output(0);
    stop_output(1);
  endfunction

  // A late SYNC0 target clears the pending update in a clock of [first, last]
  protected function void late_stop(longint unsigned first, longint unsigned last);
    update_pending = 1'b0;
    late_from = first;
    late_to = last;
    late_updates.delete();
    pending_open = 1'b0;
    mark_inexact("late target");
  endfunction

  // The late check ended in clock edge_num, as the block shows; an UPDATE in
  // that clock stays pending
  function bit resolve_late(longint unsigned edge_num);
    bit in_window;
    in_window = late_to != 0 && edge_num >= late_from && edge_num <= late_to;
    update_pending = 1'b0;
    foreach (late_updates[i]) if (late_updates[i] == edge_num) update_pending = 1'b1;
    late_updates.delete();
    pending_open = 1'b0;
    late_to = 0;
    return in_window;
  endfunction

  function logic [31:0] status_value();
    return {18'h0, overrun[1], overrun[0], late[1], late[0], cfg_err, start_late, 5'h0,
            update_pending, running[1], running[0]};
  endfunction

  // Deactivate an output: low from the next clock, with code 0
  protected function void deactivate(int n, longint unsigned edge_num);
    void'(drop_from(n, edge_num));
    if (level[n]) push_change(n, 1'b0, edge_num, 4'd0, 1'b1);
    next_cut(n, edge_num);
    if (n == 0 || !running[0]) drop_jobs_after(edge_num);
    stop_output(n);
  endfunction

  protected function void write_control(logic [31:0] value, longint unsigned edge_num);
    bit act0;
    bit act1;
    act0 = value[0];
    act1 = value[1] && sync1_en;
    mode_stored = value[3:2];

    // Stop a single-shot SYNC1 left running after SYNC0, whatever the write holds
    if (!running[0] && running[1]) deactivate(1, edge_num);

    if (!act0) begin
      if (running[0]) begin
        deactivate(0, edge_num);
        update_pending = 1'b0;
      end
      if (running[1]) deactivate(1, edge_num);
      return;
    end
    if (!act1 && running[1]) deactivate(1, edge_num);

    // Ignore ACT1 while SYNC0 runs, because SYNC1 starts only with SYNC0
    if (!running[0]) begin
      longint unsigned grant0;
      update_pending = 1'b0;
      late_updates.delete();
      pending_open = 1'b0;
      late_to = 0;
      if (!config_ok(value[3:2], cycle_shadow, width_shadow, shift_shadow, div_shadow, act1)) begin
        cfg_err = 1'b1;
        err_events++;
        return;
      end
      // A result of an earlier job acts no more from this clock on
      late1_due = 0;
      mode_active = value[3:2];
      cycle_active = cycle_shadow;
      width_active = width_shadow;
      shift_active = shift_shadow;
      div_active = div_shadow;
      number0 = 0;
      sync1_bases.delete();
      base_shown.delete();
      sync1_pending = 1'b0;
      for (int n = 0; n < 2; n++) begin
        err_rise[n] = 0;
        err_fall[n] = 0;
      end

      running[0] = 1'b1;
      phase[1] = IDLE;
      running[1] = act1;
      next_reg[0] = start_shadow;
      act_check_end = edge_num + 2 + SEQ_BUDGET;
      start_or_late0 = 1'b0;
      start_free = 1'b0;

      // Both first checks request two clocks after the write, SYNC1 first
      // when SYNC0 was granted last
      if (seq_free > edge_num + 2) mark_inexact("activation while a SYNC job runs");
      if (act1 && last_granted == 0) begin
        activation_grant1 = grant_job(1, edge_num + 2);
        grant0 = grant_job(0, edge_num + 2);
      end else begin
        grant0 = grant_job(0, edge_num + 2);
        if (act1) activation_grant1 = grant_job(1, edge_num + 2);
      end
      if (is_late(0, start_shadow, edge_num, edge_num + 2 + SEQ_BUDGET, "activation")) begin
        start_late = 1'b1;
        err_events++;
        next_push(0, edge_num + 1, start_shadow, NEXT_START);
        if (act1) next_push(1, edge_num + 1, start_shadow, NEXT_START);
        late_stop(grant0 + 6, edge_num + 1 + SEQ_BUDGET);
        stop_output(0);
        stop_output(1);
        return;
      end
      activation_edge = edge_num;
      sync0_new_target(start_shadow, edge_num + 1, edge_num + 1);
      activation_edge = 0;
      sync0_arm(edge_num + 1);
    end
  endfunction

  protected function void command(logic [31:0] value, longint unsigned edge_num);
    if (value[0] && running[0]) begin
      if (!update_pending) update_edge = edge_num;
      update_pending = 1'b1;
      update_last_edge = edge_num;
    end else if (value[0] && late_to != 0 && edge_num <= late_to) begin
      // SYNC0 runs until its late check ends, in a clock the ports do not show
      late_updates.push_back(edge_num);
      pending_open = 1'b1;
    end
    for (int n = 0; n < 2; n++) begin
      if (!value[1+n] || (n == 1 && !sync1_en)) continue;
      if (mode_active != MODE_ACK || !running[n]) continue;
      if (changes[n].size() != 0 && changes[n][$].edge_num >= edge_num) begin
        note_ambiguous($sformatf("acknowledge at edge %0d meets a planned SYNC%0d edge",
                                 edge_num, n));
      end
      if (level_in_clock(n, edge_num)) begin
        void'(drop_from(n, edge_num));
        push_change(n, 1'b0, edge_num, 4'd0, 1'b1);
      end
    end
  endfunction

  // A load or step lands: the time first shows it in the clock that ends at edge_num
  function void step(longint unsigned edge_num);
    advance(edge_num - 1);
    for (int n = 0; n < 2; n++) begin
      int dropped;
      if (!running[n] && !level[n]) continue;
      // A dropped rise makes no pulse and raises no interrupt; its target
      // counts as taken. A dropped edge leaves the placement error as it was.
      for (int i = changes[n].size() - 1; i >= 0; i--) begin
        if (changes[n][i].edge_num < edge_num) break;
        if (changes[n][i].level) rise_events[n]--;
        if (changes[n][i].placed && changes[n][i].level) err_rise[n] = changes[n][i].err_before;
        if (changes[n][i].placed && !changes[n][i].level) err_fall[n] = changes[n][i].err_before;
      end
      dropped = drop_from(n, edge_num);
      if (level[n]) push_change(n, 1'b0, edge_num, 4'd0, 1'b1);
      if (!running[n]) continue;

      // A pulse cut short is not resumed
      if (phase[n] == WAIT_FALL) begin
        if (mode_active == MODE_SINGLE) begin
          single_end(n, edge_num, edge_num);
          continue;
        end
        if (n == 0) sync0_arm(edge_num + 1);
        else sync1_after_pulse(edge_num + 1);
      end
    end

    // Check the pending targets of both outputs again from the new time
    for (int n = 0; n < 2; n++) begin
      checked_late[n] = 1'b0;
      requested[n] = running[n] && phase[n] == WAIT_RISE;
      if (!requested[n]) continue;
      checked_late[n] = is_late(n, rise_target[n], edge_num, edge_num + 1 + SEQ_BUDGET, "step");
      if (checked_late[n]) begin
        if (n == 0 && edge_num <= act_check_end) start_or_late0 = 1'b1;
        if (n == 0) begin
          late[n] = 1'b1;
          err_events++;
        end
      end else begin
        armed_from[n] = edge_num + 1;
      end
    end

    // Both checks request two clocks after the strobe, five operations each,
    // and the last result follows six clocks after the grant. With a job
    // still in flight the clock is not followed and LATE1 shows at once.
    if (checked_late[1]) begin
      if (seq_free <= edge_num + 2) begin
        bit sync1_first;
        sync1_first = !requested[0] || last_granted == 0;
        late1_due = edge_num + 2 + (sync1_first ? 0 : 5) + 6;
        last_granted = requested[0] && sync1_first ? 0 : 1;
      end else begin
        late[1] = 1'b1;
        err_events++;
      end
    end
    // Each late target sets its own bit, and a late SYNC0 target stops SYNC1 too
    if (running[0] || running[1]) mark_inexact("step");
    if (checked_late[0]) begin
      late_stop(edge_num + 1, edge_num + 8 + SEQ_BUDGET);
      stop_output(0);
      stop_output(1);
    end
    if (checked_late[1]) stop_output(1);
  endfunction

endclass
