// Otley-DC frame-side behavioral models

// Oscillator with ppm offset and wander
class odc_osc;
  real ppm;
  real wander_step_ppm;
  real wander_max_ppm;
  int unsigned wander_interval;
  real wander_ppm;

  // Edge times in ns of true time, memoized from edge base_edge on
  protected real edge_time_q[$];
  protected longint base_edge;

  function new(real ppm = 0.0, real wander_step_ppm = 0.0, real wander_max_ppm = 0.0,
               int unsigned wander_interval = 1024);
    this.ppm = ppm;
    this.wander_step_ppm = wander_step_ppm;
    this.wander_max_ppm = wander_max_ppm;
    this.wander_interval = (wander_interval == 0) ? 1 : wander_interval;
    wander_ppm = 0.0;
    base_edge = 0;
    edge_time_q.push_back(0.0);
  endfunction

  // Return the current period in true ns
  function real period();
    return 1.875 / (1.0 + (ppm + wander_ppm) * 1.0e-6);
  endfunction

  // Start counting edges at a given index and true time
  function void restart(longint edge_num, real t_true);
    edge_time_q.delete();
    edge_time_q.push_back(t_true);
    base_edge = edge_num;
  endfunction

  // Extend the edge list up to an edge
  protected function void extend(longint edge_num);
    while (base_edge + edge_time_q.size() - 1 < edge_num) begin
      longint n = base_edge + edge_time_q.size();
      if (wander_step_ppm != 0.0 && (n % wander_interval) == 0) begin
        real step = ((real'($urandom_range(2000)) / 1000.0) - 1.0) * wander_step_ppm;
        wander_ppm += step;
        if (wander_ppm > wander_max_ppm) wander_ppm = wander_max_ppm;
        if (wander_ppm < -wander_max_ppm) wander_ppm = -wander_max_ppm;
      end
      edge_time_q.push_back(edge_time_q[edge_time_q.size()-1] + period());
    end
  endfunction

  // Return the true time of an edge
  function real edge_time(longint edge_num);
    if (edge_num < base_edge) begin
      return edge_time_q[0] - real'(base_edge - edge_num) * period();
    end
    extend(edge_num);
    return edge_time_q[edge_num-base_edge];
  endfunction

  // Return the first edge at or after a true time, searching from a hint
  function longint edge_at_or_after(real t_true, longint hint);
    longint n = (hint < base_edge) ? base_edge : hint;
    while (edge_time(n) < t_true) n++;
    while (n > base_edge && edge_time(n - 1) >= t_true) n--;
    return n;
  endfunction

  // Drop edges that are no longer needed
  function void forget_before(longint edge_num);
    while (base_edge < edge_num && edge_time_q.size() > 2) begin
      void'(edge_time_q.pop_front());
      base_edge++;
    end
  endfunction
endclass

// Cable segment with a fixed propagation delay
class odc_cable;
  real delay_ns;

  function new(real delay_ns = 5.0);
    this.delay_ns = delay_ns;
  endfunction

  // Return the arrival time of a frame start sent at a true time
  function real arrive(real t_sent);
    return t_sent + delay_ns;
  endfunction

  // Set the delay from a length in metres at 5 ns per metre
  function void set_length(real metres);
    delay_ns = metres * 5.0;
  endfunction
endclass

// Sampled event delivered by a converter
typedef struct {
  longint   edge_num;
  bit [3:0] code;
  real      t_true;
} odc_conv_event_t;

// PHY-side time-to-digital converter
class odc_phy;
  odc_osc osc;
  int latency;
  protected longint hint;

  function new(odc_osc osc, int latency);
    this.osc = osc;
    this.latency = latency;
    hint = 0;
  endfunction

  // Convert a true arrival time to the sampling edge and phase code
  function odc_conv_event_t convert(real t_true);
    odc_conv_event_t ev;
    longint n;
    real r_now;
    real r_prev;
    real lead_ns;
    int code;
    n = osc.edge_at_or_after(t_true, hint);
    hint = n;
    r_now = osc.edge_time(n);
    r_prev = osc.edge_time(n - 1);

    // Scale the distance to the next edge to nominal system time
    lead_ns = (r_now - t_true) / (r_now - r_prev) * 1.875;
    code = $floor(lead_ns / 0.1171875);
    if (code > 15) code = 15;
    if (code < 0) code = 0;
    ev.edge_num = n + latency;
    ev.code = code[3:0];
    ev.t_true = t_true;
    return ev;
  endfunction
endclass

// One datagram byte slot or frame end, relative to the port-0 sampling edge
typedef struct {
  int        at;
  bit        frame_end;
  bit        ok;
  bit [11:0] addr;
  bit        rd;
  bit        wr;
  bit [7:0]  wdata;
} odc_slot_t;

// Datagram as the frame-processing unit sees it
typedef struct {
  int        first_byte;
  bit [11:0] addr;
  int        len;
  bit        rd;
  bit        wr;
  bit [7:0]  wdata[$];
} odc_datagram_t;

// Frame-processing unit: byte slots and frame end of one frame
class odc_fpu;
  int lead;
  bit random_gaps;
  int min_gap;
  int max_gap;

  // Error mode: the frame end follows the last byte by end_gap clocks, zero
  // for the same clock, whatever the spacing rules say
  bit error_mode;
  int end_gap;

  function new(int lead = 42, bit random_gaps = 1'b0);
    this.lead = lead;
    this.random_gaps = random_gaps;
    min_gap = 42;
    max_gap = 43;
    error_mode = 1'b0;
    end_gap = 42;
  endfunction

  // Return the clock of a byte position at 100 Mb/s, 42 2/3 clocks a byte
  function int byte_clock(int position);
    return lead + (position * 128) / 3;
  endfunction

  // Lay out datagrams and the frame end as slots after the port-0 edge
  function void build(odc_datagram_t dgs[$], int end_byte, bit ok, ref odc_slot_t slots[$]);
    int at;
    int last;
    slots.delete();
    last = lead - 1;
    foreach (dgs[d]) begin
      for (int i = 0; i < dgs[d].len; i++) begin
        odc_slot_t slot;
        if (random_gaps) begin
          at = (last < lead) ? lead + $urandom_range(3) : last + $urandom_range(max_gap, min_gap);
        end else begin
          at = byte_clock(dgs[d].first_byte + i);
        end
        if (at <= last) at = last + 1;
        slot.at = at;
        slot.frame_end = 1'b0;
        slot.ok = 1'b0;
        slot.addr = dgs[d].addr + 12'(i);
        slot.rd = dgs[d].rd;
        slot.wr = dgs[d].wr;
        slot.wdata = (i < dgs[d].wdata.size()) ? dgs[d].wdata[i] : 8'h00;
        slots.push_back(slot);
        last = at;
      end
    end
    begin
      odc_slot_t fe;
      at = byte_clock(end_byte);
      if (error_mode) begin
        at = last + end_gap;
      end else begin
        if (at < last + 42) at = last + 42;
        if (at < 42) at = 42;
      end
      fe.at = at;
      fe.frame_end = 1'b1;
      fe.ok = ok;
      fe.addr = '0;
      fe.rd = 1'b0;
      fe.wr = 1'b0;
      fe.wdata = '0;
      slots.push_back(fe);
    end
  endfunction
endclass

// Master that measures loops and derives propagation delays
class odc_master;
  // Forward and return delays of the slave, from its device description
  real fwd_ns[4];
  real ret_ns[4];

  function new();
    foreach (fwd_ns[k]) begin
      fwd_ns[k] = 0.0;
      ret_ns[k] = 0.0;
    end
  endfunction

  // Turn a loop difference register (signed, 2^-8 ns) into ns
  function real loop_ns(logic signed [31:0] loop);
    return real'(loop) / 256.0;
  endfunction

  // Derive the cable delay in front of port 0 from the master's own round trip
  function real upstream_delay(real round_trip_ns, real slave_loop_ns, int port);
    return (round_trip_ns - slave_loop_ns - fwd_ns[port] - ret_ns[port]) / 2.0;
  endfunction

  // Derive the delay between two slaves in a line from their loop differences
  function real segment_delay(real upper_loop_ns, real lower_loop_ns, real lower_fwd_ns,
                              real lower_ret_ns);
    return (upper_loop_ns - lower_loop_ns - lower_fwd_ns - lower_ret_ns) / 2.0;
  endfunction

  // Encode a delay in ns as the DELAY register value (2^-8 ns)
  function bit [31:0] delay_reg(real delay_ns);
    longint scaled = longint'(delay_ns * 256.0);
    return scaled[31:0];
  endfunction
endclass
