// Otley-DC line environment: cables, converters, frame units and the master

// Shared handles and the record folder
odc_checker     chk;
odc_apb_driver  apb                [NODES];
odc_clock_reset clk_rst            [NODES];
string          out_dir;

// Applied difference seen at the datagram engine's port
typedef struct {
  real         t_apply;
  logic [31:0] e;
  logic [31:0] trim_before;
  logic [31:0] trim;
} line_update_t;

line_update_t updates    [NODES][$];

// Rising SYNC0 output change: the clock edge, its tick and the fine code
typedef struct {
  real      edge_time;
  real      tick;
  bit [3:0] code;
  real      ppm;
} line_pin_t;

line_pin_t    sync_pins  [NODES][$];

// Line layout in true ns: cable n feeds node n, node n forwards from port 0 to
// its next port out after proc_ns, and from port 1 back to port 0 after ret_ns
real          cable_ns   [NODES];
real          proc_ns    [NODES];
real          ret_ns     [NODES];
real          osc_nominal[NODES];
real          wander_step_ppm;

// Servo settings of the run
int           cycle_ns;
int           sync_period_ns;
int           gain_acq_p;
int           gain_acq_i;
int           gain_track_p;
int           gain_track_i;
int           slew_acq;
int           slew_track;
int           trim_clamp;
int           lock_thresh;
int           unlock_thresh;
int           lock_count;
int           ref_timeout;

// Master state
real          t_first_cycle;
int           next_cycle;
logic [31:0]  delay_reg  [NODES];
longint       delay_ts   [NODES];
longint       offset_ns  [NODES];

// Record files
int           scenario_fd;
int           node_fd    [NODES];
int           update_index[NODES];

// Frame layout in bytes from the start of frame: the first datagram's data
// follows the Ethernet, EtherCAT and datagram headers
localparam int FIRST_DATA_BYTE = 34;
localparam int DG_OVERHEAD = 12;
localparam int MIN_END_BYTE = 72;
localparam real POLL_AFTER_NS = 9000.0;
localparam int MEASURE_FRAMES = 8;

// One datagram and what each node does with it
class line_datagram;
  int        first_byte;
  bit [11:0] addr;
  int        len;
  bit        rd         [NODES];
  bit        wr         [NODES];
endclass

// One frame on its way down the line and back
class line_frame;
  int              cycle;
  line_datagram    dgs            [$];
  bit       [ 7:0] data           [int];
  int              end_byte;
  real             t_sent;
  real             sof_true       [NODES];
  longint unsigned sof_edge       [NODES];
  systime_t        sof_time       [NODES];
  bit       [ 3:0] sof_code       [NODES];
  bit              sof_seen       [NODES];
  logic     [63:0] written        [NODES];
  bit              ended          [NODES];

  function new(int cycle);
    this.cycle = cycle;
    end_byte = MIN_END_BYTE;
    foreach (sof_seen[n]) begin
      sof_seen[n] = 1'b0;
      ended[n] = 1'b0;
      written[n] = '0;
    end
  endfunction

  // Append a datagram after the last one, with its data bytes
  function line_datagram add(bit [11:0] addr, int len, logic [63:0] value = '0);
    line_datagram dg = new();
    dg.first_byte = (dgs.size() == 0) ? FIRST_DATA_BYTE :
        dgs[$].first_byte + dgs[$].len + DG_OVERHEAD;
    dg.addr = addr;
    dg.len = len;
    foreach (dg.rd[n]) begin
      dg.rd[n] = 1'b0;
      dg.wr[n] = 1'b0;
    end
    for (int i = 0; i < len; i++) data[dg.first_byte+i] = (i < 8) ? value[8*i+:8] : 8'h00;
    dgs.push_back(dg);
    if (end_byte < dg.first_byte + len + 6) end_byte = dg.first_byte + len + 6;
    return dg;
  endfunction

  // Bytes of a datagram as a little-endian value
  function logic [63:0] value_of(line_datagram dg);
    logic [63:0] value = '0;
    for (int i = 0; i < dg.len && i < 8; i++) value[8*i+:8] = data[dg.first_byte+i];
    return value;
  endfunction
endclass

// Timestamp of a start of frame from the sampled time and the phase code
function automatic ts_t line_sof_ts(systime_t stamp, bit [3:0] code);
  return {stamp.ns, stamp.frac[31:24]} - ts_t'(3 * TICK_TS + FINE_STEP_TS * code + HALF_STEP_TS);
endfunction

// Signed 96-bit time difference in ns
function automatic real line_time_ns(logic [95:0] value);
  longint signed whole;
  whole = longint'(value[95:32]);
  return real'(whole) + real'(value[31:0]) / 4294967296.0;
endfunction

// Node time at the current true instant, as a base value and a fraction of a tick
function automatic bit line_node_time(int n, output logic [95:0] base, output real extra);
  real         span;
  real         into;
  logic [95:0] tick;
  base = time_at_edge[n];
  extra = 0.0;
  into = $realtime - edge_last[n];
  if (into <= 0.0) return 1'b1;
  span = edge_next[n] - edge_last[n];
  tick = node_time[n] - time_at_edge[n];
  if (tick[95:32] != 64'd1) return 1'b0;
  extra = into / span * line_time_ns(tick);
  return 1'b1;
endfunction

// Error of a follower against the reference now, in ns
function automatic bit line_error(int n, output real error_ns);
  logic [95:0] base_ref;
  logic [95:0] base_node;
  real         extra_ref;
  real         extra_node;
  bit          good;
  good = line_node_time(0, base_ref, extra_ref);
  good &= line_node_time(n, base_node, extra_node);
  error_ns = line_time_ns(base_node - base_ref) + extra_node - extra_ref;
  return good;
endfunction

// Wait until a true time
task automatic line_wait_until(real t_true);
  if (t_true > $realtime) #(t_true - $realtime);
endtask

// Register access on one node, failing the run on an error response
task automatic line_write(int n, logic [11:0] addr, logic [31:0] data);
  logic slverr;
  apb[n].write(addr, data, 4'hF, slverr);
  chk.check(slverr === 1'b0, $sformatf("node %0d write 0x%03h answered without error", n, addr));
endtask

task automatic line_read(int n, logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  apb[n].read(addr, data, slverr);
  chk.check(slverr === 1'b0 && !$isunknown(data),
            $sformatf("node %0d read 0x%03h known and without error", n, addr));
endtask

task automatic line_write64(int n, logic [11:0] addr, logic [63:0] data);
  line_write(n, addr, data[31:0]);
  line_write(n, addr + 12'h4, data[63:32]);
endtask

task automatic line_read64(int n, logic [11:0] addr, output logic [63:0] data);
  line_read(n, addr, data[31:0]);
  line_read(n, addr + 12'h4, data[63:32]);
endtask

// PHY converter: sample a start of frame in the node's clock and deliver it
// with its phase code SOF_LATENCY clocks later
task automatic line_phy_event(int n, int port, real t_true, line_frame frame);
  real             lead;
  real             period;
  int              code;
  longint unsigned sampled;
  systime_t        stamp;
  line_wait_until(t_true);
  @(posedge vif[n].clk);
  period = edge_last[n] - edge_prev[n];
  lead = edge_last[n] - t_true;
  code = $floor(lead * 16.0 / period);
  if (code > 15) code = 15;
  if (code < 0) code = 0;
  repeat (SOF_LATENCY - 1) @(posedge vif[n].clk);
  @(negedge vif[n].clk);
  vif[n].sof_valid[port] = 1'b1;
  vif[n].sof_phase[port] = 4'(code);
  @(posedge vif[n].clk);
  sampled = vif[n].cycle + 1;
  stamp = time_at_edge[n];
  @(negedge vif[n].clk);
  vif[n].sof_valid[port] = 1'b0;
  vif[n].sof_phase[port] = 4'h0;
  if (port == 0) begin
    frame.sof_true[n] = t_true;
    frame.sof_edge[n] = sampled;
    frame.sof_time[n] = stamp;
    frame.sof_code[n] = 4'(code);
    frame.sof_seen[n] = 1'b1;
    line_fpu(n, frame);
  end
endtask

// Frame-processing unit: byte slots at 42 2/3 clocks a byte from the port-0
// start of frame, then the good frame end
task automatic line_fpu(int n, line_frame frame);
  longint unsigned base;
  base = frame.sof_edge[n];
  foreach (frame.dgs[d]) begin
    line_datagram dg = frame.dgs[d];
    if (!dg.rd[n] && !dg.wr[n]) continue;
    for (int i = 0; i < dg.len; i++) begin
      int              position;
      longint unsigned slot;
      position = dg.first_byte + i;
      slot = base + longint'(position) * 128 / 3;
      clk_rst[n].before_edge(slot);
      vif[n].dg_valid = 1'b1;
      vif[n].dg_addr = dg.addr + 12'(i);
      vif[n].dg_read = dg.rd[n];
      vif[n].dg_write = dg.wr[n];
      vif[n].dg_wdata = frame.data[position];
      if (dg.wr[n] && i < 8) frame.written[n][8*i+:8] = frame.data[position];
      @(negedge vif[n].clk);
      vif[n].dg_valid = 1'b0;
      vif[n].dg_read = 1'b0;
      vif[n].dg_write = 1'b0;
      vif[n].dg_wdata = 8'h00;
      if (dg.rd[n]) begin
        while (vif[n].cycle + 1 < slot + DG_RD_LATENCY) @(posedge vif[n].clk);
        chk.check(vif[n].dg_rvalid === 1'b1,
                  $sformatf("node %0d frame %0d: read byte 0x%03h valid %0d clocks after its strobe", n,
                            frame.cycle, dg.addr + 12'(i), DG_RD_LATENCY));
        line_check_inserted(n, frame, dg.addr + 12'(i), vif[n].dg_rdata);
        frame.data[position] = vif[n].dg_rdata;
      end
    end
  end
  clk_rst[n].before_edge(base + longint'(frame.end_byte) * 128 / 3);
  vif[n].dg_frame_end = 1'b1;
  vif[n].dg_frame_ok = 1'b1;
  @(negedge vif[n].clk);
  vif[n].dg_frame_end = 1'b0;
  vif[n].dg_frame_ok = 1'b0;
  frame.ended[n] = 1'b1;
endtask

// Compensated time of a frame at a node, from the specification
function automatic ts_t line_comp(int n, line_frame frame);
  return line_sof_ts(frame.sof_time[n], frame.sof_code[n]) - ts_t'(delay_reg[n]);
endfunction

// Inserted system-time bytes carry the compensated time in whole ns
function automatic void line_check_inserted(int n, line_frame frame, logic [11:0] addr,
                                            logic [7:0] seen);
  ts_t        comp;
  logic [7:0] expected;
  int         index;
  if (addr < REG_SYSTIME_LO || addr > REG_SYSTIME_LO + 12'h7) return;
  index = int'(addr - REG_SYSTIME_LO);
  comp = line_comp(n, frame);
  expected = comp[8*index+8+:8];
  chk.check(seen === expected, $sformatf("node %0d frame %0d: inserted byte %0d seen 0x%02h, expected 0x%02h",
                                         n, frame.cycle, index, seen, expected));
endfunction

// Time difference that a follower forms from a reference write, saturated
function automatic logic [31:0] line_expected_tdiff(int n, line_frame frame);
  ts_t         diff;
  logic signed [71:0] value;
  diff = line_comp(n, frame) - {frame.written[n], 8'h80};
  value = signed'(diff);
  if (value > 72'sh7FFF_FFFF) return 32'h7FFF_FFFF;
  if (value < -72'sh8000_0000) return 32'h8000_0000;
  return value[31:0];
endfunction

// Send a frame from the master now: every port sees it at its true arrival time
task automatic line_send(line_frame frame);
  real arrive[NODES];
  real back[NODES];
  frame.t_sent = $realtime;
  arrive[0] = frame.t_sent + cable_ns[0];
  for (int n = 1; n < NODES; n++) arrive[n] = arrive[n-1] + proc_ns[n-1] + cable_ns[n];
  back[NODES-1] = arrive[NODES-1] + proc_ns[NODES-1];
  for (int n = NODES - 2; n >= 0; n--) back[n] = back[n+1] + cable_ns[n+1] + ((n + 1 < NODES - 1) ? ret_ns[n+1] : 0.0);
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      line_phy_event(node, 0, arrive[node], frame);
    join_none
    frame.sof_true[n] = arrive[n];
  end
  if (NUM_PORTS > 1) begin
    for (int n = 0; n < NODES - 1; n++) begin
      automatic int node = n;
      fork
        line_phy_event(node, 1, back[node], null);
      join_none
    end
  end
endtask

// Wait for every node to end a frame
task automatic line_wait_frame(line_frame frame);
  foreach (frame.ended[n]) wait (frame.ended[n]);
endtask

// Start the clocks at random phases and reset every node
task automatic line_power_up();
  for (int n = 0; n < NODES; n++) begin
    osc_ppm[n] = osc_nominal[n];
    edge_last[n] = 0.0;
    edge_prev[n] = -TICK_NS;
    edge_next[n] = 1.0 + real'($urandom_range(1874)) / 1000.0;
    time_at_edge[n] = '0;
  end
  clock_run = 1'b1;
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      clk_rst[node].reset(8);
    join_none
  end
  wait fork;
  for (int n = 0; n < NODES; n++) begin
    delay_reg[n] = '0;
    delay_ts[n] = 0;
    offset_ns[n] = 0;
    update_index[n] = 0;
  end
  next_cycle = 0;
endtask

// Servo, monitor and forwarding settings on every node; node 0 is the reference
task automatic line_configure();
  logic [31:0] gains;
  gains = {3'b0, 5'(gain_track_i), 3'b0, 5'(gain_track_p), 3'b0, 5'(gain_acq_i), 3'b0, 5'(gain_acq_p)};
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      begin
        line_write(node, REG_SERVO_GAIN, gains);
        line_write(node, REG_TRIM_CLAMP, trim_clamp);
        line_write(node, REG_SLEW_ACQ, slew_acq);
        line_write(node, REG_SLEW_TRACK, slew_track);
        line_write(node, REG_LOCK_THRESH, lock_thresh);
        line_write(node, REG_UNLOCK_THRESH, unlock_thresh);
        line_write(node, REG_LOCK_COUNT, lock_count);
        line_write(node, REG_REF_TIMEOUT, ref_timeout);
        line_write(node, REG_FWD1, 32'(longint'(proc_ns[node] * 256.0)));
        line_write(node, REG_CTRL, (node == 0) ? 32'h2 : 32'h0);
      end
    join_none
  end
  wait fork;
endtask

// Frame cycle of the master: wander the oscillators and note them
task automatic line_begin_cycle(int cycle);
  line_wait_until(t_first_cycle + real'(cycle) * real'(cycle_ns));
  for (int n = 0; n < NODES; n++) begin
    real step;
    step = (real'($urandom_range(2000000)) / 1000000.0 - 1.0) * wander_step_ppm;
    osc_ppm[n] += step;
  end
  if (scenario_fd != 0)
    $fdisplay(scenario_fd, "%0d,%.6f,%.6f,%.6f,%.6f", cycle, $realtime, osc_ppm[0], osc_ppm[1],
              osc_ppm[2]);
endtask

// Measure the loops with armed frames and derive each node's delay and offset,
// as an EtherCAT master does
task automatic line_measure_delays(longint extra_offset_ns);
  longint loop_sum[NODES];
  logic [63:0] rx0[NODES];
  logic [31:0] frac[NODES];
  logic [31:0] status[NODES];
  logic [31:0] loop_reg[NODES];
  longint local_ts[NODES];
  real    loop_mean[NODES];
  real    segment[NODES];
  real    delay[NODES];
  foreach (loop_sum[n]) loop_sum[n] = 0;
  chk.note($sformatf("delay measurement over %0d armed frames", MEASURE_FRAMES));
  for (int m = 0; m < MEASURE_FRAMES; m++) begin
    line_frame    frame;
    line_datagram dg;
    line_begin_cycle(next_cycle);
    frame = new(next_cycle);
    dg = frame.add(REG_RX_ARM, 4, 64'h0);
    foreach (dg.wr[n]) dg.wr[n] = 1'b1;
    line_send(frame);
    line_wait_frame(frame);
    clk_rst[0].clocks(200);
    for (int n = 0; n < NODES; n++) begin
      automatic int node = n;
      fork
        begin
          line_read(node, REG_RX_STATUS, status[node]);
          line_read64(node, REG_RX0_LO, rx0[node]);
          line_read(node, REG_RX_FRAC, frac[node]);
          line_read(node, REG_LOOP1, loop_reg[node]);
        end
      join_none
    end
    wait fork;
    for (int n = 0; n < NODES; n++) begin
      bit port1_back = (n < NODES - 1) && NUM_PORTS > 1 && LOOP_DIFF_EN;
      chk.check(status[n][8] === 1'b1, $sformatf("node %0d frame %0d: port 0 receive time valid", n, m));
      if (port1_back) begin
        chk.check(status[n][9] === 1'b1 && status[n][13] === 1'b0,
                  $sformatf("node %0d frame %0d: loop difference valid and in range (RX_STATUS 0x%08h)",
                            n, m, status[n]));
        loop_sum[n] += longint'(signed'(loop_reg[n]));
      end
      local_ts[n] = longint'({rx0[n], frac[n][7:0]});
    end
    next_cycle++;
  end

  // Segment delays from the loops, with the slaves' own forwarding delays
  for (int n = 0; n < NODES; n++) loop_mean[n] = real'(loop_sum[n]) / real'(MEASURE_FRAMES) / 256.0;
  if (NUM_PORTS > 1 && LOOP_DIFF_EN) begin
    for (int n = NODES - 1; n >= 1; n--) begin
      real lower = (n < NODES - 1) ? loop_mean[n] + ret_ns[n] : 0.0;
      segment[n] = (loop_mean[n-1] - lower - proc_ns[n]) / 2.0;
    end
  end else begin
    // Without port 1 the master takes the cable delays from its configuration
    for (int n = 1; n < NODES; n++) segment[n] = cable_ns[n];
  end
  delay[0] = 0.0;
  for (int n = 1; n < NODES; n++) delay[n] = delay[n-1] + proc_ns[n-1] + segment[n];

  for (int n = 1; n < NODES; n++) begin
    real true_delay = 0.0;
    for (int k = 1; k <= n; k++) true_delay += proc_ns[k-1] + cable_ns[k];
    delay_ts[n] = longint'(delay[n] * 256.0);
    offset_ns[n] = (local_ts[0] + delay_ts[n] - local_ts[n]) / 256 + extra_offset_ns;
    chk.note($sformatf("node %0d: delay %.3f ns (line %.3f ns), offset %0d ns", n, delay[n],
                       true_delay, offset_ns[n]));
    chk.check(delay[n] - true_delay < 0.2 && true_delay - delay[n] < 0.2,
              $sformatf("node %0d: measured delay %.3f ns within 0.2 ns of the line's %.3f ns", n,
                        delay[n], true_delay));
  end
endtask

// Write DELAY and OFFSET to the followers in one frame, committed at its end
task automatic line_write_offsets();
  line_frame frame;
  line_begin_cycle(next_cycle);
  frame = new(next_cycle);
  for (int n = 1; n < NODES; n++) begin
    line_datagram dg_delay;
    line_datagram dg_offset;
    dg_delay = frame.add(REG_DELAY, 4, 64'(delay_ts[n]));
    dg_delay.wr[n] = 1'b1;
    dg_offset = frame.add(REG_OFFSET_LO, 8, 64'(offset_ns[n]));
    dg_offset.wr[n] = 1'b1;
  end
  line_send(frame);
  line_wait_frame(frame);
  for (int n = 1; n < NODES; n++) delay_reg[n] = 32'(delay_ts[n]);
  clk_rst[0].clocks(200);
  for (int n = 1; n < NODES; n++) begin
    logic [31:0] delay_seen;
    logic [63:0] offset_seen;
    line_read(n, REG_DELAY, delay_seen);
    line_read64(n, REG_OFFSET_LO, offset_seen);
    chk.check(delay_seen === delay_reg[n], $sformatf("node %0d: DELAY 0x%08h committed by datagram", n,
                                                     delay_seen));
    chk.check(offset_seen === 64'(offset_ns[n]),
              $sformatf("node %0d: OFFSET 0x%016h committed by datagram", n, offset_seen));
  end
  next_cycle++;
endtask

// Start SYNC0 on every node at one system time, a whole number of periods ahead
task automatic line_start_sync(int period_ns, int width_ns);
  logic [63:0] start;
  start = node_time[0].ns + 64'd600_000;
  start = start - (start % 64'(period_ns)) + 64'(period_ns);
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      begin
        line_write64(node, REG_SYNC0_START_LO, start);
        line_write(node, REG_SYNC0_CYCLE, period_ns);
        line_write(node, REG_SYNC0_WIDTH, width_ns);
        sync_start[node] = start;
        sync_cycle[node] = period_ns;
        line_write(node, REG_SYNC_CTRL, 32'h1);
        sync_active[node] = 1'b1;
      end
    join_none
  end
  wait fork;
  sync_period_ns = period_ns;
  chk.note($sformatf("SYNC0 every %0d ns from %0d ns", period_ns, start));
endtask
