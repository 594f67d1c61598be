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
// its next port out after proc_ns, and from port 1 back to port 0 after ret_ns,
// or after proc_gbe_ns and ret_gbe_ns when both links run at 1 Gb/s
real          cable_ns   [NODES];
real          proc_ns    [NODES];
real          ret_ns     [NODES];
real          proc_gbe_ns[NODES];
real          ret_gbe_ns [NODES];

// Link speeds: link n feeds port 0 of node n, so port 1 of node n is on link n + 1
bit           link_gbe   [NODES];

// Frame-processing unit at 1 Gb/s: frame end after the last check-sequence byte,
// and frames sent in pairs with the shortest interframe gap
int           end_lag_clocks;
bit           gap_mode;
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
longint       offset_reg [NODES];
logic [31:0]  loop_reg_last[NODES];

// Register state that the checks follow: forwarding constants and tags, the
// speed recorded with DELAY, and the sticky speed bits of RX_STATUS
logic [31:0]  fwd_reg    [NODES];
bit   [ 1:0]  fwd_tag    [NODES];
bit           delay_gbe  [NODES];
bit           delay_known[NODES];
bit   [ 3:0]  speed_changed[NODES];
bit   [ 3:0]  tag_mismatch [NODES];
bit           port_gbe_last [NODES][2];
bit           port_gbe_known[NODES][2];

// Frame end to the next port-0 start of frame, in clocks, and the frame-end lag
longint unsigned end_edge_last[NODES];
int           end_to_sof_min[NODES];
real          end_lag_max[NODES];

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
localparam real BYTE_NS = 80.0;
localparam real BYTE_NS_GBE = 8.0;
localparam int GBE_STEPS = 30;
localparam int GAP_BYTES = 16;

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
  bit       [ 4:0] sof_code       [NODES];
  bit              sof_gbe        [NODES];
  bit              sof_seen       [NODES];
  systime_t        back_time      [NODES];
  bit       [ 4:0] back_code      [NODES];
  bit              back_gbe       [NODES];
  bit              back_seen      [NODES];
  logic     [63:0] written        [NODES];
  bit              ended          [NODES];

  function new(int cycle);
    this.cycle = cycle;
    end_byte = MIN_END_BYTE;
    foreach (sof_seen[n]) begin
      sof_seen[n] = 1'b0;
      back_seen[n] = 1'b0;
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

// Correction of a start-of-frame stamp for its speed and phase code
function automatic int line_sof_correction(bit gbe, bit [4:0] code);
  int step_code;
  if (GBE_EN && gbe) begin
    step_code = (code > GBE_CODE_MAX) ? GBE_CODE_MAX : int'(code);
    return SOF_LATENCY_GBE * TICK_TS + GBE_STEP_TS * step_code + GBE_HALF_STEP_TS;
  end
  return SOF_LATENCY * TICK_TS + FINE_STEP_TS * int'(code[3:0]) + HALF_STEP_TS;
endfunction

// Timestamp of a start of frame from the sampled time, the speed and the phase code
function automatic ts_t line_sof_ts(systime_t stamp, bit gbe, bit [4:0] code);
  return {stamp.ns, stamp.frac[31:24]} - ts_t'(line_sof_correction(gbe, code));
endfunction

// Speed of a port as the block sees it
function automatic bit line_port_gbe(int n, int port);
  if (!GBE_EN) return 1'b0;
  if (port == 0) return link_gbe[n];
  return (n < NODES - 1) ? link_gbe[n+1] : 1'b0;
endfunction

// Forwarding time of node n for a frame of the given length in bytes. A node
// that forwards into a faster link holds the frame until its tail can follow
// at the higher rate, so that time grows with the frame.
function automatic real line_forward_ns(int n, bit downstream, bit in_gbe, bit out_gbe, int length);
  real slow;
  real fast;
  slow = downstream ? proc_ns[n] : ret_ns[n];
  fast = downstream ? proc_gbe_ns[n] : ret_gbe_ns[n];
  if (in_gbe && out_gbe) return fast;
  if (!in_gbe && !out_gbe) return slow;
  if (in_gbe) return slow;
  return fast + real'(length - 1) * (BYTE_NS - BYTE_NS_GBE);
endfunction

// Forwarding from port 0 out of the next port, which for the last node is its own port 0
function automatic real line_down_ns(int n, int length);
  bit out_gbe;
  out_gbe = (n < NODES - 1) ? link_gbe[n+1] : link_gbe[n];
  return line_forward_ns(n, 1'b1, link_gbe[n], out_gbe, length);
endfunction

function automatic real line_ret_ns(int n, int length);
  return line_forward_ns(n, 1'b0, link_gbe[n+1], link_gbe[n], length);
endfunction

function automatic bit line_all_gbe();
  foreach (link_gbe[n]) if (!link_gbe[n]) return 1'b0;
  return 1'b1;
endfunction

function automatic bit line_any_gbe();
  foreach (link_gbe[n]) if (link_gbe[n]) return 1'b1;
  return 1'b0;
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
// with its phase code SOF_LATENCY clocks later, or SOF_LATENCY_GBE clocks
// later with the finer code of the gigabit converter
task automatic line_phy_event(int n, int port, real t_true, bit gbe, line_frame frame);
  real             lead;
  real             period;
  int              steps;
  int              latency;
  int              code;
  longint unsigned sampled;
  systime_t        stamp;
  steps = gbe ? GBE_STEPS : 16;
  latency = gbe ? SOF_LATENCY_GBE : SOF_LATENCY;
  line_wait_until(t_true);
  @(posedge vif[n].clk);
  period = edge_last[n] - edge_prev[n];
  lead = edge_last[n] - t_true;
  code = $floor(lead * real'(steps) / period);
  if (code > steps - 1) code = steps - 1;
  if (code < 0) code = 0;
  repeat (latency - 1) @(posedge vif[n].clk);
  @(negedge vif[n].clk);
  vif[n].sof_valid[port] = 1'b1;
  vif[n].sof_gbe[port] = gbe;
  vif[n].sof_phase[port] = 5'(code);
  @(posedge vif[n].clk);
  sampled = vif[n].cycle + 1;
  stamp = time_at_edge[n];
  @(negedge vif[n].clk);
  vif[n].sof_valid[port] = 1'b0;
  vif[n].sof_gbe[port] = 1'b0;
  vif[n].sof_phase[port] = 5'h0;

  // Follow the speed each port had last, which sets SPEED_CHANGED on a change
  if (GBE_EN && port < 2) begin
    if (port_gbe_known[n][port] && port_gbe_last[n][port] != gbe) speed_changed[n][port] = 1'b1;
    port_gbe_known[n][port] = 1'b1;
    port_gbe_last[n][port] = gbe;
  end

  if (port == 0) begin
    if (end_edge_last[n] != 0 && int'(sampled - end_edge_last[n]) < end_to_sof_min[n])
      end_to_sof_min[n] = int'(sampled - end_edge_last[n]);
    frame.sof_true[n] = t_true;
    frame.sof_edge[n] = sampled;
    frame.sof_time[n] = stamp;
    frame.sof_code[n] = 5'(code);
    frame.sof_gbe[n] = gbe;
    frame.sof_seen[n] = 1'b1;
    line_fpu(n, frame);
  end else if (frame != null) begin
    frame.back_time[n] = stamp;
    frame.back_code[n] = 5'(code);
    frame.back_gbe[n] = gbe;
    frame.back_seen[n] = 1'b1;
  end
endtask

// Clock of byte slot position after the port-0 start of frame: 42 2/3 clocks a
// byte at 100 Mb/s, 4 4/15 clocks (8 ns) at 1 Gb/s
function automatic longint unsigned line_byte_slot(line_frame frame, int n, int position);
  if (frame.sof_gbe[n]) return frame.sof_edge[n] + longint'(position) * 64 / 15;
  return frame.sof_edge[n] + longint'(position) * 128 / 3;
endfunction

// Check a read byte DG_RD_LATENCY clocks after its strobe, and carry it in the frame
task automatic line_fpu_read(int n, line_frame frame, longint unsigned slot, logic [11:0] addr,
                             int position);
  while (vif[n].cycle + 1 < slot + DG_RD_LATENCY) @(posedge vif[n].clk);
  chk.check(vif[n].dg_rvalid === 1'b1,
            $sformatf("node %0d frame %0d: read byte 0x%03h valid %0d clocks after its strobe", n,
                      frame.cycle, addr, DG_RD_LATENCY));
  line_check_inserted(n, frame, addr, vif[n].dg_rdata);
  frame.data[position] = vif[n].dg_rdata;
endtask

// Frame-processing unit: byte slots from the port-0 start of frame, then the
// good frame end
task automatic line_fpu(int n, line_frame frame);
  longint unsigned end_edge;
  foreach (frame.dgs[d]) begin
    line_datagram dg = frame.dgs[d];
    if (!dg.rd[n] && !dg.wr[n]) continue;
    for (int i = 0; i < dg.len; i++) begin
      int              position;
      longint unsigned slot;
      position = dg.first_byte + i;
      slot = line_byte_slot(frame, n, position);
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

      // Gigabit bytes come 4 or 5 clocks apart, before the read data returns
      if (dg.rd[n]) begin
        automatic longint unsigned read_slot = slot;
        automatic logic [11:0] read_addr = dg.addr + 12'(i);
        automatic int read_position = position;
        fork
          line_fpu_read(n, frame, read_slot, read_addr, read_position);
        join_none
      end
    end
  end

  // End the frame: at 1 Gb/s the lag counts from the last check-sequence byte at the PHY
  if (frame.sof_gbe[n]) begin
    real t_last;
    real lag;
    t_last = frame.sof_true[n] + real'(frame.end_byte - 1) * BYTE_NS_GBE;
    line_wait_until(t_last);
    end_edge = vif[n].cycle + longint'(end_lag_clocks);
    clk_rst[n].before_edge(end_edge);
    vif[n].dg_frame_end = 1'b1;
    vif[n].dg_frame_ok = 1'b1;
    @(negedge vif[n].clk);

    // Count the lag in the node's own clocks
    lag = (edge_last[n] - t_last) / (edge_last[n] - edge_prev[n]);
    if (lag > end_lag_max[n]) end_lag_max[n] = lag;
  end else begin
    end_edge = line_byte_slot(frame, n, frame.end_byte);
    clk_rst[n].before_edge(end_edge);
    vif[n].dg_frame_end = 1'b1;
    vif[n].dg_frame_ok = 1'b1;
    @(negedge vif[n].clk);
  end
  vif[n].dg_frame_end = 1'b0;
  vif[n].dg_frame_ok = 1'b0;
  end_edge_last[n] = end_edge;
  wait fork;
  frame.ended[n] = 1'b1;
endtask

// Compensated time of a frame at a node, from the specification
function automatic ts_t line_comp(int n, line_frame frame);
  return line_sof_ts(frame.sof_time[n], frame.sof_gbe[n], frame.sof_code[n]) - ts_t'(delay_reg[n]);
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

// A follower drops the difference of a frame whose port-0 speed differs from
// the speed recorded with DELAY
function automatic bit line_speed_drop(int n, line_frame frame);
  return GBE_EN && delay_known[n] && frame.sof_gbe[n] != delay_gbe[n];
endfunction

// Send a frame from the master at t_sent: every port sees it at its true arrival time
task automatic line_send(line_frame frame, real t_sent);
  real arrive[NODES];
  real back[NODES];
  int  length;
  length = frame.end_byte;
  frame.t_sent = t_sent;
  arrive[0] = frame.t_sent + cable_ns[0];
  for (int n = 1; n < NODES; n++) arrive[n] = arrive[n-1] + line_down_ns(n - 1, length) + cable_ns[n];
  back[NODES-1] = arrive[NODES-1] + line_down_ns(NODES - 1, length);
  for (int n = NODES - 2; n >= 0; n--)
    back[n] = back[n+1] + cable_ns[n+1] + ((n + 1 < NODES - 1) ? line_ret_ns(n + 1, length) : 0.0);
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    automatic bit gbe = link_gbe[n];
    fork
      line_phy_event(node, 0, arrive[node], gbe, frame);
    join_none
    frame.sof_true[n] = arrive[n];
  end
  if (NUM_PORTS > 1) begin
    for (int n = 0; n < NODES - 1; n++) begin
      automatic int node = n;
      automatic bit gbe = link_gbe[n+1];
      fork
        line_phy_event(node, 1, back[node], gbe, frame);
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
    offset_reg[n] = 0;
    loop_reg_last[n] = '0;
    update_index[n] = 0;
    fwd_reg[n] = '0;
    fwd_tag[n] = 2'b00;
    delay_gbe[n] = 1'b0;
    delay_known[n] = 1'b0;
    speed_changed[n] = 4'h0;
    tag_mismatch[n] = 4'h0;
    end_edge_last[n] = 0;
    end_to_sof_min[n] = 1 << 30;
    end_lag_max[n] = 0.0;
    for (int p = 0; p < 2; p++) begin
      port_gbe_last[n][p] = 1'b0;
      port_gbe_known[n][p] = 1'b0;
    end
  end
  next_cycle = 0;
endtask

// Forwarding constant of port 1 and its speed tag, for the measurement frame
task automatic line_write_forwarding(int n);
  bit [1:0] tag;
  fwd_reg[n] = 32'(longint'(line_down_ns(n, MIN_END_BYTE) * 256.0));
  tag = {line_port_gbe(n, 1), line_port_gbe(n, 0)};
  line_write(n, REG_FWD1, fwd_reg[n]);

  // Leave the tag at its reset value on a line without gigabit links
  if (line_any_gbe() || fwd_tag[n] != 2'b00) line_write(n, REG_FWD_SPEED, 32'(tag));
  if (line_any_gbe() || fwd_tag[n] != 2'b00) fwd_tag[n] = (GBE_EN && LOOP_DIFF_EN) ? tag : 2'b00;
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
        line_write_forwarding(node);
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

// Receive times and loop difference of one armed frame against the stamps of
// the converter model
function automatic void line_check_measurement(int n, line_frame frame, int m, logic [31:0] status,
                                               logic [63:0] rx0, logic [31:0] rx1, logic [31:0] frac,
                                               logic [31:0] loop_seen);
  bit          port1_back;
  bit          mismatch;
  ts_t         t0;
  ts_t         local0;
  logic [39:0] t1;
  logic [39:0] local1;
  logic [39:0] span;
  longint      loop_value;
  logic [31:0] loop_expected;
  logic [31:0] status_expected;
  logic [31:0] status_mask;
  port1_back = (n < NODES - 1) && NUM_PORTS > 1 && LOOP_DIFF_EN;

  // Port 0
  t0 = line_sof_ts(frame.sof_time[n], frame.sof_gbe[n], frame.sof_code[n]);
  local0 = t0 - ts_t'(offset_reg[n] * 256);
  chk.check_eq($sformatf("node %0d frame %0d: RX0", n, m), rx0, local0[TS_W-1:8]);
  chk.check_eq($sformatf("node %0d frame %0d: RX_FRAC port 0", n, m), frac[7:0], local0[7:0]);

  // Port 1 and the loop difference, which a tag mismatch leaves unchanged
  mismatch = 1'b0;
  if (port1_back) begin
    chk.check(frame.back_seen[n], $sformatf("node %0d frame %0d: frame came back on port 1", n, m));
    t1 = {frame.back_time[n].ns[31:0], frame.back_time[n].frac[31:24]} -
        40'(line_sof_correction(frame.back_gbe[n], frame.back_code[n]));
    local1 = t1 - 40'(offset_reg[n] * 256);
    chk.check_eq($sformatf("node %0d frame %0d: RX1", n, m), rx1, local1[39:8]);
    chk.check_eq($sformatf("node %0d frame %0d: RX_FRAC port 1", n, m), frac[15:8], local1[7:0]);
    mismatch = fwd_tag[n] != {line_port_gbe(n, 1), line_port_gbe(n, 0)};
    span = t1 - t0[39:0];
    loop_value = longint'(signed'(span)) - longint'(fwd_reg[n]);
    if (loop_value > 64'sh7FFF_FFFF) loop_expected = 32'h7FFF_FFFF;
    else if (loop_value < -64'sh8000_0000) loop_expected = 32'h8000_0000;
    else loop_expected = 32'(loop_value);
    if (mismatch) loop_expected = loop_reg_last[n];
    chk.check_eq($sformatf("node %0d frame %0d: LOOP1%s", n, m, mismatch ? " kept on a tag mismatch" : ""),
                 loop_seen, loop_expected);
    if (mismatch) tag_mismatch[n][1] = 1'b1;
  end

  // Status: valid ports, their speeds, and the sticky speed bits
  status_expected = '0;
  status_expected[8] = 1'b1;
  status_expected[16] = line_port_gbe(n, 0);
  if (port1_back) begin
    status_expected[9] = 1'b1;
    status_expected[17] = line_port_gbe(n, 1);
  end
  status_expected[23:21] = tag_mismatch[n][3:1];
  status_expected[27:24] = speed_changed[n];
  status_mask = 32'hFFFF_FFFE;
  chk.check_eq($sformatf("node %0d frame %0d: RX_STATUS without DONE", n, m), status & status_mask,
               status_expected);
endfunction

// One armed frame on every node, read back once every port has seen it
task automatic line_measure_frame(int m, output logic [31:0] loop_seen[NODES],
                                  output longint local_ts[NODES], output real t_sent);
  line_frame    frame;
  line_datagram dg;
  logic [63:0]  rx0   [NODES];
  logic [31:0]  rx1   [NODES];
  logic [31:0]  frac  [NODES];
  logic [31:0]  status[NODES];
  logic [31:0]  loop  [NODES];
  line_begin_cycle(next_cycle);
  frame = new(next_cycle);
  dg = frame.add(REG_RX_ARM, 4, 64'h0);
  foreach (dg.wr[n]) dg.wr[n] = 1'b1;
  t_sent = $realtime;
  line_send(frame, t_sent);
  line_wait_frame(frame);
  if (NUM_PORTS > 1) for (int n = 0; n < NODES - 1; n++) wait (frame.back_seen[n]);
  clk_rst[0].clocks(200);
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    fork
      begin
        line_read(node, REG_RX_STATUS, status[node]);
        line_read64(node, REG_RX0_LO, rx0[node]);
        line_read(node, REG_RX1, rx1[node]);
        line_read(node, REG_RX_FRAC, frac[node]);
        line_read(node, REG_LOOP1, loop[node]);
      end
    join_none
  end
  wait fork;

  // Copy the loop differences out after the reads, because an output of a
  // task may not be written after a timing control
  loop_seen = loop;
  for (int n = 0; n < NODES; n++) begin
    line_check_measurement(n, frame, m, status[n], rx0[n], rx1[n], frac[n], loop_seen[n]);
    loop_reg_last[n] = loop_seen[n];
    local_ts[n] = longint'({rx0[n], frac[n][7:0]});
  end
  next_cycle++;
endtask

// Measure the loops with armed frames and derive each node's delay and offset,
// as an EtherCAT master does
task automatic line_measure_delays(longint extra_offset_ns);
  longint      loop_sum[NODES];
  logic [31:0] loop_seen[NODES];
  longint      local_ts[NODES];
  longint      first_ts;
  real         t_sent;
  real         t_first;
  real         rate;
  real         loop_mean[NODES];
  real         segment[NODES];
  real         delay[NODES];
  foreach (loop_sum[n]) loop_sum[n] = 0;
  chk.note($sformatf("delay measurement over %0d armed frames", MEASURE_FRAMES));
  for (int m = 0; m < MEASURE_FRAMES; m++) begin
    line_measure_frame(m, loop_seen, local_ts, t_sent);
    for (int n = 0; n < NODES - 1; n++) loop_sum[n] += longint'(signed'(loop_seen[n]));
    if (m == 0) begin
      first_ts = local_ts[0];
      t_first  = t_sent;
    end
  end

  // Scale the slaves' forwarding times, known in ns of the master's clock, to
  // the reference's clock that measures the loops. A store-and-forward return of
  // 5 us at 100 ppm would otherwise put 0.25 ns into the delay.
  rate = real'(local_ts[0] - first_ts) / 256.0 / (t_sent - t_first);
  chk.note($sformatf("reference clock %.2f ppm from the master's clock", (rate - 1.0) * 1.0e6));

  // Segment delays from the loops, with the slaves' own forwarding delays
  for (int n = 0; n < NODES; n++) loop_mean[n] = real'(loop_sum[n]) / real'(MEASURE_FRAMES) / 256.0;
  if (NUM_PORTS > 1 && LOOP_DIFF_EN) begin
    for (int n = NODES - 1; n >= 1; n--) begin
      real lower = (n < NODES - 1) ? loop_mean[n] + rate * line_ret_ns(n, MIN_END_BYTE) : 0.0;
      segment[n] = (loop_mean[n-1] - lower - rate * line_down_ns(n, MIN_END_BYTE)) / 2.0;
    end
  end else begin
    // Without port 1 the master takes the cable delays from its configuration
    for (int n = 1; n < NODES; n++) segment[n] = cable_ns[n];
  end
  delay[0] = 0.0;
  for (int n = 1; n < NODES; n++) delay[n] = delay[n-1] + rate * line_down_ns(n - 1, MIN_END_BYTE) + segment[n];

  for (int n = 1; n < NODES; n++) begin
    real true_delay = 0.0;
    for (int k = 1; k <= n; k++) true_delay += line_down_ns(k - 1, MIN_END_BYTE) + cable_ns[k];
    delay_ts[n] = longint'(delay[n] * 256.0);
    offset_ns[n] = (local_ts[0] + delay_ts[n] - local_ts[n]) / 256 + extra_offset_ns;
    chk.note($sformatf("node %0d: delay %.3f ns (line %.3f ns), offset %0d ns", n, delay[n],
                       true_delay, offset_ns[n]));
    chk.check(delay[n] - true_delay < 0.2 && true_delay - delay[n] < 0.2,
              $sformatf("node %0d: measured delay %.3f ns within 0.2 ns of the line's %.3f ns", n,
                        delay[n], true_delay));
  end
endtask

// Write DELAY, and OFFSET with it if asked, to the followers in one frame,
// committed at its end
task automatic line_write_delays(bit with_offset);
  line_frame frame;
  line_begin_cycle(next_cycle);
  frame = new(next_cycle);
  for (int n = 1; n < NODES; n++) begin
    line_datagram dg_delay;
    line_datagram dg_offset;
    dg_delay = frame.add(REG_DELAY, 4, 64'(delay_ts[n]));
    dg_delay.wr[n] = 1'b1;
    if (with_offset) begin
      dg_offset = frame.add(REG_OFFSET_LO, 8, 64'(offset_ns[n]));
      dg_offset.wr[n] = 1'b1;
    end
  end
  line_send(frame, $realtime);
  line_wait_frame(frame);
  for (int n = 1; n < NODES; n++) begin
    delay_reg[n] = 32'(delay_ts[n]);
    delay_gbe[n] = frame.sof_gbe[n];
    delay_known[n] = 1'b1;
    if (with_offset) offset_reg[n] = offset_ns[n];
  end
  clk_rst[0].clocks(200);
  for (int n = 1; n < NODES; n++) begin
    logic [31:0] delay_seen;
    logic [63:0] offset_seen;
    line_read(n, REG_DELAY, delay_seen);
    line_read64(n, REG_OFFSET_LO, offset_seen);
    chk.check(delay_seen === delay_reg[n], $sformatf("node %0d: DELAY 0x%08h committed by datagram", n,
                                                     delay_seen));
    chk.check(offset_seen === 64'(offset_reg[n]),
              $sformatf("node %0d: OFFSET 0x%016h committed by datagram", n, offset_seen));
  end
  next_cycle++;
endtask

task automatic line_write_offsets();
  line_write_delays(1'b1);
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
