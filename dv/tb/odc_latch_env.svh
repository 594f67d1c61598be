// Otley-DC LATCH pin models

// Level and code presented at the block in one clock
typedef struct {
  bit          level;
  logic [3:0]  code;
  bit          has_pin_time;
  logic [95:0] pin_time;
} odc_latch_drive_t;

// Converters behind the two LATCH pins. A pin change at a system time on the
// node's own scale reaches the block LATCH_LATENCY clocks later as a level
// change with its fine code.
class odc_latch_pins;
  virtual odc_tb_if        vif;
  odc_time_model           time_base;

  // Scheduled level changes by input and sampling clock
  odc_latch_drive_t        drive          [MAX_LATCH][longint unsigned];
  bit                      level          [MAX_LATCH];
  bit                      planned        [MAX_LATCH];

  // Pin times of the edges the block sampled, by input and clock
  logic             [95:0] pin_times      [MAX_LATCH][longint unsigned];
  int unsigned             changes_driven;

  // Oscillator of the node for pin times given in true time
  odc_osc                  osc;
  longint                  osc_hint;

  localparam logic [95:0] TICK = {64'd1, NOMINAL_FRAC};
  localparam logic [95:0] FINE_STEP = 96'h0_1E00_0000;

  function new(virtual odc_tb_if vif, odc_time_model time_base);
    this.vif = vif;
    this.time_base = time_base;
    clear();
  endfunction

  function void clear();
    for (int n = 0; n < MAX_LATCH; n++) begin
      drive[n].delete();
      pin_times[n].delete();
      level[n]   = 1'b0;
      planned[n] = 1'b0;
    end
    changes_driven = 0;
    osc_hint = 0;
  endfunction

  // Time of clock edge e, extrapolated from the next edge with the trim in force
  function logic [95:0] edge_time(longint unsigned e);
    longint unsigned base;
    base = vif.cycle + 1;
    if (e < base) return time_base.at(e);
    return time_base.at(base) + 96'(e - base) * time_base.increment();
  endfunction

  // Sampling clock and code of a pin change at system time t: the first edge
  // E with time(E) - LATENCY ticks > t, and floor((time(E) - LATENCY ticks -
  // t) / step) limited to 15
  function longint unsigned convert(logic [95:0] t, output logic [3:0] code);
    longint unsigned base;
    longint unsigned e;
    logic [95:0] lead;
    logic [95:0] reach;
    logic [95:0] steps;
    base  = vif.cycle + 2;
    reach = t + 96'(LATCH_LATENCY) * TICK;
    if ($signed(edge_time(base) - reach) <= 0)
      e = base + longint'((reach - edge_time(base)) / time_base.increment());
    else e = base;
    while ($signed(edge_time(e) - reach) <= 0) e++;
    while (e > base && $signed(edge_time(e - 1) - reach) > 0) e--;
    if (e == base && $signed(edge_time(e - 1) - reach) > 0)
      $error("LATCH pin change at %0h is too close to now (edge %0d)", t, base);
    lead  = edge_time(e) - reach;
    steps = lead / FINE_STEP;
    code  = (steps > 15) ? 4'd15 : 4'(steps);
    return e;
  endfunction

  // Pin change at system time t; returns the sampling clock
  function longint unsigned pin_change(int n, bit new_level, logic [95:0] t);
    odc_latch_drive_t item;
    longint unsigned  e;
    e = convert(t, item.code);
    item.level = new_level;
    item.has_pin_time = 1'b1;
    item.pin_time = t;
    put(n, e, item);
    return e;
  endfunction

  // System time of a true time between two edges of the node's oscillator,
  // linear within the tick
  function logic [95:0] system_time(real t_true);
    longint n;
    real edge_before;
    real edge_after;
    real part;
    n = osc.edge_at_or_after(t_true, osc_hint);
    osc_hint = n;
    edge_before = osc.edge_time(n - 1);
    edge_after = osc.edge_time(n);
    part = (t_true - edge_before) / (edge_after - edge_before);
    return edge_time(n - 1) + 96'(longint'(part * 1.875 * 4294967296.0));
  endfunction

  // Pin change at a true time; returns the sampling clock
  function longint unsigned pin_change_true(int n, bit new_level, real t_true);
    return pin_change(n, new_level, system_time(t_true));
  endfunction

  // Level change seen in clock e with a given code, for exact meet cases
  function void level_at(int n, longint unsigned e, bit new_level, logic [3:0] code);
    odc_latch_drive_t item;
    item.level = new_level;
    item.code = code;
    item.has_pin_time = 1'b0;
    item.pin_time = '0;
    put(n, e, item);
  endfunction

  // Change to the opposite of the last planned level; returns the new level
  function bit toggle_at(int n, longint unsigned e, logic [3:0] code);
    level_at(n, e, !planned[n], code);
    return planned[n];
  endfunction

  function void put(int n, longint unsigned e, odc_latch_drive_t item);
    if (drive[n].exists(e)) $error("LATCH input %0d: two changes in clock %0d", n, e);
    if (e <= vif.cycle + 1) $error("LATCH input %0d: change in clock %0d is too late", n, e);
    drive[n][e] = item;
    planned[n]  = item.level;
  endfunction

  function bit idle();
    return drive[0].size() == 0 && drive[1].size() == 0;
  endfunction

  // Drive the inputs for clock e in its low phase. Codes outside a level
  // change are random, because the block must ignore them.
  function void drive_clock(longint unsigned e);
    for (int n = 0; n < MAX_LATCH; n++) begin
      if (drive[n].exists(e)) begin
        odc_latch_drive_t item;
        item = drive[n][e];
        vif.latch[n] = item.level;
        vif.latch_fine[n] = item.code;
        if (item.level != level[n]) changes_driven++;
        level[n] = item.level;
        if (item.has_pin_time) pin_times[n][e] = item.pin_time;
        drive[n].delete(e);
      end else begin
        vif.latch[n] = level[n];
        vif.latch_fine[n] = 4'($urandom);
      end
    end
  endfunction
endclass
