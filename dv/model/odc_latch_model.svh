// Otley-DC LATCH unit model

typedef class odc_time_model;

// Interrupt event of the LATCH unit in one clock
typedef struct {
  longint unsigned edge_number;
  logic [14:0]     set_bits;
  longint unsigned window_end;
} odc_latch_irq_t;

// Input levels and codes of one clock
typedef struct {
  logic [MAX_LATCH-1:0]      level;
  logic [MAX_LATCH-1:0][3:0] code;
} odc_latch_sample_t;

// Register write on the path in one clock
typedef struct {
  longint unsigned path_edge;
  logic [11:0]     word;
  logic [31:0]     data;
  logic [3:0]      strb;
} odc_latch_write_t;

// Timestamp of one edge kept by a slot
typedef struct {
  int              slot;
  longint unsigned edge_clock;
  ts_t             value;
  bit              value_known;
  bit              ptp_domain;
} odc_latch_stamp_t;

class odc_latch_model;

  // Latest result clock after the edge clock k, and the round-robin place of
  // JOB_LATCH0 among the twelve sources
  localparam int unsigned BOUND = SEQ_BUDGET;
  localparam int unsigned RR_LATCH0 = 6;
  localparam int unsigned RR_SOURCES = 12;
  localparam int unsigned NO_FINE_CODE = 8;

  // Build
  int unsigned             num_latch;
  bit                      fine_en;
  odc_time_model           time_base;

  // PTP counter, null without PTP_EN, and the domain bits of PTP_CTRL
  odc_time_model           ptp_time;
  logic              [1:0] ptp_domain;

  // Registers
  logic              [1:0] continuous;
  bit                      armed                     [NUM_LATCH_SLOTS];
  ts_t                     stamp                     [NUM_LATCH_SLOTS];
  bit                      stamp_known               [NUM_LATCH_SLOTS];
  longint unsigned         stamp_edge                [NUM_LATCH_SLOTS];
  bit                      fresh                     [NUM_LATCH_SLOTS];
  bit                      overrun                   [NUM_LATCH_SLOTS];
  bit                      stepped                   [NUM_LATCH_SLOTS];
  bit                      stepped_known             [NUM_LATCH_SLOTS];
  bit                      domain                    [NUM_LATCH_SLOTS];

  // Slot conversions: busy from the clock after the edge to the result clock
  bit                      busy                      [NUM_LATCH_SLOTS];
  bit                      granted                   [NUM_LATCH_SLOTS];
  longint unsigned         request_clock             [NUM_LATCH_SLOTS];
  longint unsigned         result_clock              [NUM_LATCH_SLOTS];
  longint unsigned         blur_until                [NUM_LATCH_SLOTS];
  odc_latch_stamp_t        converting                [NUM_LATCH_SLOTS];

  // Sequencer seen by the LATCH jobs: free from seq_free, last grant's place
  longint unsigned         seq_free;
  int unsigned             rr_last;

  // Edge clocks in which other sources may hold the sequencer, so only the
  // bound r <= k + 42 is known for their results
  longint unsigned         contended_from;
  longint unsigned         contended_to;

  // Inputs and writes not yet processed, and the processed clock
  odc_latch_sample_t       samples[longint unsigned];
  odc_latch_write_t        writes                    [              $];
  longint unsigned         done_clock;
  longint unsigned         first_clock;
  bit                      have_previous;
  odc_latch_sample_t       previous;

  // Interrupt events for the host model, and counts for the tests
  odc_latch_irq_t          irq_q                     [              $];
  int unsigned             edges_seen;
  int unsigned             edges_dropped;
  int unsigned             edges_ignored;

  function new(int unsigned num_latch, bit fine_en, odc_time_model time_base);
    this.num_latch = num_latch;
    this.fine_en   = fine_en;
    this.time_base = time_base;
    reset(0);
  endfunction

  // Reset released so that clock first_edge is the first clock after it
  function void reset(longint unsigned first_edge);
    continuous = '0;
    ptp_domain = '0;
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
      armed[s] = 1'b0;
      stamp[s] = '0;
      stamp_known[s] = 1'b1;
      stamp_edge[s] = 0;
      fresh[s] = 1'b0;
      overrun[s] = 1'b0;
      stepped[s] = 1'b0;
      stepped_known[s] = 1'b1;
      domain[s] = 1'b0;
      busy[s] = 1'b0;
      granted[s] = 1'b0;
      request_clock[s] = 0;
      result_clock[s] = 0;
      blur_until[s] = 0;
    end
    seq_free = first_edge;
    rr_last = RR_SOURCES - 1;
    contended_from = 0;
    contended_to = 0;
    samples.delete();
    writes.delete();
    first_clock = first_edge;
    done_clock = (first_edge == 0) ? 0 : first_edge - 1;
    have_previous = 1'b0;
    irq_q.delete();
    edges_seen = 0;
    edges_dropped = 0;
    edges_ignored = 0;
  endfunction

  function bit slot_built(int s);
    return (s / 2) < int'(num_latch);
  endfunction

  // Inputs seen in clock k, recorded in clock order
  function void sample (longint unsigned k, logic [MAX_LATCH-1:0] level,
                        logic [MAX_LATCH-1:0][3:0] code);
    odc_latch_sample_t item;
    if (k < first_clock) return;
    item.level = level;
    item.code  = code;
    samples[k] = item;
  endfunction

  // Register write on the path in clock x
  function void write(logic [11:0] word, logic [31:0] data, logic [3:0] strb, longint unsigned x);
    odc_latch_write_t item;
    item.path_edge = x;
    item.word = word;
    item.data = data;
    item.strb = strb;
    writes.push_back(item);
  endfunction

  // Take LATCH jobs from edge clock from_clock to to_clock as running beside
  // other sequencer jobs
  function void contend(longint unsigned from_clock, longint unsigned to_clock);
    contended_from = from_clock;
    contended_to   = to_clock;
  endfunction

  // Another source was granted after the last LATCH job, so the next round
  // of LATCH grants starts at JOB_LATCH0
  function void others_granted();
    rr_last = RR_LATCH0 - 1;
  endfunction

  // Step strobe of one domain in a clock of [from_clock, to_clock]
  function bit step_in(longint unsigned from_clock, longint unsigned to_clock, bit ptp = 1'b0);
    odc_time_model clock_base;
    clock_base = ptp ? ptp_time : time_base;
    foreach (clock_base.strobe_edges[i]) begin
      if (clock_base.strobe_edges[i] >= from_clock && clock_base.strobe_edges[i] <= to_clock)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function void push_irq(longint unsigned edge_number, logic [14:0] bits,
                         longint unsigned window_end = 0);
    odc_latch_irq_t item;
    item.edge_number = edge_number;
    item.set_bits = bits;
    item.window_end = window_end;
    irq_q.push_back(item);
  endfunction

  // Grant in clock c to the first waiting slot after the last grant
  function void grant(longint unsigned c);
    if (c < seq_free) return;
    for (int step = 1; step <= int'(RR_SOURCES); step++) begin
      int unsigned place;
      int s;
      place = (rr_last + step) % RR_SOURCES;
      if (place < RR_LATCH0 || place >= RR_LATCH0 + NUM_LATCH_SLOTS) continue;
      s = place - RR_LATCH0;
      if (!busy[s] || granted[s] || request_clock[s] > c) continue;
      granted[s] = 1'b1;
      if (result_clock[s] == 0) result_clock[s] = c + 3;
      seq_free = c + 2;
      rr_last  = place;
      return;
    end
  endfunction

  // Result of slot s in clock r, written at the end of it
  function void land(int s, longint unsigned r);
    stamp[s] = converting[s].value;
    stamp_known[s] = converting[s].value_known;
    stamp_edge[s] = converting[s].edge_clock;
    fresh[s] = 1'b1;
    stepped[s] = step_in(converting[s].edge_clock + 1, r, converting[s].ptp_domain);
    domain[s] = converting[s].ptp_domain;
    stepped_known[s] = blur_until[s] == 0;
    busy[s] = 1'b0;
    granted[s] = 1'b0;
    result_clock[s] = 0;
    if (blur_until[s] == 0) push_irq(r + 1, (s < 2) ? 15'(1) << IRQ_LATCH0 : 15'(1) << IRQ_LATCH1);
    blur_until[s] = 0;
  endfunction

  // Edge of slot s in clock k that finds its slot open
  function bit take_edge(int s, longint unsigned k, logic [3:0] code);
    logic [95:0] now;
    ts_t raw;
    bit ptp;
    edges_seen++;
    if (!continuous[s/2]) armed[s] = 1'b0;
    if (busy[s]) begin
      overrun[s] = 1'b1;
      edges_dropped++;
      return 1'b1;
    end
    ptp = ptp_time != null && ptp_domain[s/2];
    now = ptp ? ptp_time.at(k) : time_base.at(k);
    raw = {now[95:32], now[31:24]};
    busy[s] = 1'b1;
    granted[s] = 1'b0;
    request_clock[s] = k + 1;
    result_clock[s] = 0;
    blur_until[s] = 0;
    converting[s].slot = s;
    converting[s].edge_clock = k;
    converting[s].value = convert(raw, fine_en ? code : 4'(NO_FINE_CODE));
    converting[s].value_known = ptp ? ptp_time.known(k) : time_base.known(k);
    converting[s].ptp_domain = ptp;
    if (k >= contended_from && k <= contended_to) begin
      result_clock[s] = k + BOUND;
      blur_until[s]   = k + BOUND;
      push_irq(k + 1, (s < 2) ? 15'(1) << IRQ_LATCH0 : 15'(1) << IRQ_LATCH1, k + BOUND + 1);
    end
    return 1'b0;
  endfunction

  // Timestamp of an edge from its raw time and code
  static function ts_t convert(ts_t raw, logic [3:0] code);
    return raw - ts_t'(LATCH_LATENCY * TICK_TS + FINE_STEP_TS * int'(code) + HALF_STEP_TS);
  endfunction

  // Writes of one clock, after the edges of that clock
  function void apply_write(odc_latch_write_t item);
    case (item.word)
      REG_LATCH_CTRL: begin
        for (int n = 0; n < MAX_LATCH; n++) begin
          if (n >= int'(num_latch)) continue;
          if (item.strb[0]) continuous[n] = item.data[n];
          if (item.strb[1] && item.data[8+n]) begin
            armed[2*n]   = 1'b1;
            armed[2*n+1] = 1'b1;
          end
        end
      end
      REG_PTP_CTRL: begin
        if (ptp_time != null && item.strb[0])
          for (int n = 0; n < int'(num_latch); n++) ptp_domain[n] = item.data[n];
      end
      default: ;
    endcase
  endfunction

  // Process clock k: clears, landings, edges, then writes
  function void process(longint unsigned k);
    bit                drop_pulse;
    odc_latch_write_t  now_writes [$];
    odc_latch_sample_t item;
    bit                have_item;

    while (writes.size() != 0 && writes[0].path_edge <= k) begin
      if (writes[0].path_edge == k) now_writes.push_back(writes[0]);
      void'(writes.pop_front());
    end

    // Clear NEW and OVERRUN first, so a set of the same clock stays
    foreach (now_writes[i]) begin
      if (now_writes[i].word == REG_LATCH_STATUS && now_writes[i].strb[0]) begin
        for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
          if (!slot_built(s)) continue;
          if (now_writes[i].data[s]) fresh[s] = 1'b0;
          if (now_writes[i].data[4+s]) overrun[s] = 1'b0;
        end
      end
    end

    // Grant and land
    grant(k);
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) if (busy[s] && result_clock[s] == k) land(s, k);

    // Edges against the previous clock's levels
    have_item = samples.exists(k);
    if (have_item) item = samples[k];
    drop_pulse = 1'b0;
    if (have_item && have_previous && k > first_clock) begin
      for (int n = 0; n < int'(num_latch); n++) begin
        int s;
        if ($isunknown(item.level[n]) || $isunknown(previous.level[n])) continue;
        if (item.level[n] == previous.level[n]) continue;
        s = item.level[n] ? 2 * n : 2 * n + 1;
        if (continuous[n] || armed[s]) drop_pulse |= take_edge(s, k, item.code[n]);
        else edges_ignored++;
      end
    end
    if (drop_pulse) push_irq(k + 1, 15'(1) << IRQ_LATCH_OVERRUN);
    if (have_item) begin
      previous = item;
      have_previous = 1'b1;
      samples.delete(k);
    end else begin
      have_previous = 1'b0;
    end

    // Arms and modes written in clock k act from clock k + 1
    foreach (now_writes[i]) apply_write(now_writes[i]);
  endfunction

  // Process every clock before x, so the state is the one held in clock x
  function void settle(longint unsigned x);
    while (done_clock + 1 < x) begin
      done_clock++;
      if (done_clock >= first_clock) process(done_clock);
    end
  endfunction

  // Slot s converts beside other jobs, so a read in clock x may see either value
  function bit slot_open(int s, longint unsigned x);
    return busy[s] && blur_until[s] != 0 && x > converting[s].edge_clock + 4;
  endfunction

  // Register values in clock x, after settle(x)
  function logic [31:0] status_word();
    logic [31:0] value;
    value = '0;
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
      if (!slot_built(s)) continue;
      value[s] = fresh[s];
      value[4+s] = overrun[s];
      value[8+s] = armed[s];
      value[12+s] = stepped[s];
      value[16+s] = domain[s];
    end
    return value;
  endfunction

  function logic [31:0] word_value(logic [11:0] word);
    logic [31:0] value;
    value = '0;
    case (word)
      REG_LATCH_CTRL: for (int n = 0; n < int'(num_latch); n++) value[n] = continuous[n];
      REG_LATCH_STATUS: value = status_word();
      REG_LATCH_FRAC:
      for (int s = 0; s < NUM_LATCH_SLOTS; s++) if (slot_built(s)) value[8*s+:8] = stamp[s][7:0];
      default: begin
        int s;
        s = int'((word - REG_LATCH0_RISE_LO) >> 3);
        if (word >= REG_LATCH0_RISE_LO && s < NUM_LATCH_SLOTS && slot_built(s))
          value = word[2] ? stamp[s][71:40] : stamp[s][39:8];
      end
    endcase
    return value;
  endfunction

  // Bits of a word that the model predicts in clock x
  function logic [31:0] word_care(logic [11:0] word, longint unsigned x);
    logic [31:0] care;
    care = '1;
    for (int s = 0; s < NUM_LATCH_SLOTS; s++) begin
      bit open;
      open = slot_open(s, x);
      if (word == REG_LATCH_STATUS) begin
        if (open) begin
          care[s] = 1'b0;
          care[12+s] = 1'b0;
        end
        if (open) care[16+s] = 1'b0;
        if (!stepped_known[s]) care[12+s] = 1'b0;
      end
      if (word == REG_LATCH_FRAC && (open || !stamp_known[s])) care[8*s+:8] = '0;
    end
    return care;
  endfunction

  function logic [63:0] group_value(logic [11:3] group, longint unsigned x, output bit known);
    int s;
    s = int'(({group, 3'b000} - REG_LATCH0_RISE_LO) >> 3);
    known = 1'b1;
    if (s < 0 || s >= NUM_LATCH_SLOTS || !slot_built(s)) return '0;
    known = stamp_known[s] && !slot_open(s, x);
    return stamp[s][71:8];
  endfunction

endclass
