// Otley-DC line environment: cables, converters, frame units and the master

// Shared handles and the record folder
odc_checker     chk;
odc_apb_driver  apb                [NODES];
semaphore       apb_lock           [NODES];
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

// Ring: link NODES runs from port 1 of the last node to the master's second
// port. The plain line is the ring without that cable.
real          ring_cable_ns;
bit           ring_gbe;
bit           ring_on;
bit           master_b_up;
bit           cable_up   [NODES+1];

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
logic [63:0]  master_estimate;

// Register state that the checks follow: forwarding constants and tags, the
// speed recorded with DELAY, and the sticky speed bits of RX_STATUS
logic [31:0]  fwd_reg    [NODES];
bit   [ 1:0]  fwd_tag    [NODES];
logic [31:0]  rfwd_reg   [NODES];
bit   [ 1:0]  rfwd_tag   [NODES];
bit           delay_gbe  [NODES];
bit           delay_known[NODES];
bit   [ 3:0]  speed_changed[NODES];
bit   [ 3:0]  tag_mismatch [NODES];
bit           port_gbe_last [NODES][2];
bit           port_gbe_known[NODES][2];

// Ring registers that the checks follow: RING and REV_ACTIVE, the link levels
// and CHANGED bits, the stale flag with its last event and measurement start,
// the port-1 speed recorded with DELAY, and the drop bits of DG_STATUS
bit   [ 3:1]  rev_reg      [NODES];
bit   [ 3:1]  rev_active   [NODES];
bit   [ 3:0]  link_level   [NODES];
bit   [ 3:0]  link_changed [NODES];
bit           delay_stale  [NODES];
longint unsigned stale_edge[NODES];
longint unsigned arm_edge  [NODES];
bit           delay_gbe_port1[NODES];
bit   [10:0]  dg_sticky    [NODES];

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
localparam int LOOP_CLOCKS = 32;

// DG_STATUS bits of dropped differences and the stale flag
localparam int DG_SPEED = 8;
localparam int DG_CIRC = 9;
localparam int DG_OLD_DELAY = 10;
localparam int DG_DELAY_STALE = 16;

// One datagram and what each node does with it
class line_datagram;
  int        first_byte;
  bit [11:0] addr;
  int        len;
  bit        rd         [NODES];
  bit        wr         [NODES];
endclass

// One frame and its two copies, one from each master port. Each node processes
// at most one copy, so the node fields hold that copy's events; the copies
// differ only in their data.
class line_frame;
  int              cycle;
  line_datagram    dgs            [$];
  bit       [ 7:0] data           [2][int];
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
  bit              back_rev       [NODES];
  logic     [63:0] written        [NODES];
  bit              ended          [NODES];

  // Path of each copy: the copy that each node processes, its place in that
  // copy, the circulating mark it carries there, and the master port at which
  // each copy came back (-1 for none)
  bit              processes      [NODES];
  int              copy_of        [NODES];
  int              order          [NODES];
  bit              circ           [NODES];
  bit              after_ref      [NODES];
  int              back_port      [2];
  real             t_back         [2];
  int              pending;

  // Reference write and drops at each node's frame end
  bit              ref_write      [NODES];
  bit       [10:0] drop_bits      [NODES];

  function new(int cycle);
    this.cycle = cycle;
    end_byte = MIN_END_BYTE;
    pending = 0;
    foreach (sof_seen[n]) begin
      sof_seen[n] = 1'b0;
      back_seen[n] = 1'b0;
      back_rev[n] = 1'b0;
      ended[n] = 1'b0;
      written[n] = '0;
      processes[n] = 1'b0;
      copy_of[n] = -1;
      order[n] = -1;
      circ[n] = 1'b0;
      after_ref[n] = 1'b0;
      ref_write[n] = 1'b0;
      drop_bits[n] = '0;
    end
    foreach (back_port[c]) begin
      back_port[c] = -1;
      t_back[c] = 0.0;
    end
  endfunction

  // Append a datagram after the last one, with its data bytes in both copies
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
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < len; i++) data[c][dg.first_byte+i] = (i < 8) ? value[8*i+:8] : 8'h00;
    dgs.push_back(dg);
    if (end_byte < dg.first_byte + len + 6) end_byte = dg.first_byte + len + 6;
    return dg;
  endfunction

  // Replace a datagram's data in one copy
  function void set_value(int copy, line_datagram dg, logic [63:0] value);
    for (int i = 0; i < dg.len && i < 8; i++) data[copy][dg.first_byte+i] = value[8*i+:8];
  endfunction

  // Bytes of a datagram as a little-endian value, in one copy
  function logic [63:0] value_of(line_datagram dg, int copy = 0);
    logic [63:0] value = '0;
    for (int i = 0; i < dg.len && i < 8; i++) value[8*i+:8] = data[copy][dg.first_byte+i];
    return value;
  endfunction

  // Bytes of a datagram in the copy that node n processed
  function logic [63:0] value_at(line_datagram dg, int n);
    return value_of(dg, (copy_of[n] < 0) ? 0 : copy_of[n]);
  endfunction
endclass

// Port-1 events of a node: the frame opened by its last port-0 start of frame,
// whether a forward port still waits for its first event, and the last event
// since that start of frame for a reversed port
line_frame    open_frame   [NODES];
bit           open_forward [NODES];
bit           window_seen  [NODES];
systime_t     window_time  [NODES];
bit   [ 4:0]  window_code  [NODES];
bit           window_gbe   [NODES];

// Last armed frame, whose paths the ring master reads
line_frame    measured_frame;

// Last frame of a cycle, whose paths the master sees, and RING writes that the
// next cycle's frame carries
line_frame    last_frame;
bit           ring_write_pending[NODES];
bit   [ 3:1]  ring_write_value  [NODES];

// Differences dropped per cause, counted by the model
int           drops_circ     [NODES];
int           drops_old_delay[NODES];
int           drops_speed    [NODES];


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

// Speed of link i, where link NODES closes the ring
function automatic bit line_link_gbe(int i);
  return (i < NODES) ? link_gbe[i] : ring_gbe;
endfunction

function automatic real line_cable_ns(int i);
  return (i < NODES) ? cable_ns[i] : ring_cable_ns;
endfunction

// Link i is up when its cable is whole, and the ring link also needs the
// master's second port
function automatic bit line_link_up(int i);
  if (i < NODES) return cable_up[i];
  return ring_on && cable_up[NODES] && master_b_up;
endfunction

// Speed of a port as the block sees it
function automatic bit line_port_gbe(int n, int port);
  if (!GBE_EN) return 1'b0;
  if (port == 0) return link_gbe[n];
  if (n < NODES - 1) return link_gbe[n+1];
  return ring_on ? ring_gbe : 1'b0;
endfunction

// Link levels of a node's ports; ports 2 and 3 are not cabled
function automatic bit [3:0] line_link_levels(int n);
  return {2'b00, line_link_up(n + 1), line_link_up(n)};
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

// Forwarding of the ring paths: from port 0 out of port 1, from port 0 back out
// of port 0 past a closed port 1, from port 1 out of port 0, and from the
// processing of a frame looped at a closed port 0 out of port 1
function automatic real line_out_ns(int n, int length);
  return line_forward_ns(n, 1'b1, line_link_gbe(n), line_link_gbe(n + 1), length);
endfunction

function automatic real line_turn_ns(int n, int length);
  return line_forward_ns(n, 1'b1, line_link_gbe(n), line_link_gbe(n), length);
endfunction

function automatic real line_back_ns(int n, int length);
  return line_forward_ns(n, 1'b0, line_link_gbe(n + 1), line_link_gbe(n), length);
endfunction

function automatic real line_looped_ns(int n, int length);
  return line_forward_ns(n, 1'b1, line_link_gbe(n + 1), line_link_gbe(n + 1), length);
endfunction

function automatic bit line_all_gbe();
  foreach (link_gbe[n]) if (!link_gbe[n]) return 1'b0;
  return !ring_on || ring_gbe;
endfunction

function automatic bit line_any_gbe();
  foreach (link_gbe[n]) if (link_gbe[n]) return 1'b1;
  return ring_on && ring_gbe;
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

// Register access on one node, failing the run on an error response. The lock
// keeps the PTP stack's accesses from overlapping the line's on one APB port.
task automatic line_write(int n, logic [11:0] addr, logic [31:0] data);
  logic slverr;
  apb_lock[n].get(1);
  apb[n].write(addr, data, 4'hF, slverr);
  apb_lock[n].put(1);
  chk.check(slverr === 1'b0, $sformatf("node %0d write 0x%03h answered without error", n, addr));
endtask

task automatic line_read(int n, logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  apb_lock[n].get(1);
  apb[n].read(addr, data, slverr);
  apb_lock[n].put(1);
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
// later with the finer code of the gigabit converter. A frame that entered on
// port 1 and loops at a closed port 0 is reported again on port 0, as the
// frame-processing unit must do, LOOP_CLOCKS clocks later with the same code.
task automatic line_phy_event(int n, int port, real t_true, bit gbe, line_frame frame, bit looped = 1'b0);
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
  line_track_speed(n, port, gbe);

  if (port == 0) begin
    line_sof_accepted(n, frame, t_true, sampled, stamp, 5'(code), gbe);
    line_fpu(n, frame);
  end else begin
    line_port1_event(n, stamp, 5'(code), gbe);
    if (looped) begin
      clk_rst[n].before_edge(sampled + LOOP_CLOCKS);
      vif[n].sof_valid[0] = 1'b1;
      vif[n].sof_gbe[0] = gbe;
      vif[n].sof_phase[0] = 5'(code);
      @(posedge vif[n].clk);
      sampled = vif[n].cycle + 1;
      stamp = time_at_edge[n];
      @(negedge vif[n].clk);
      vif[n].sof_valid[0] = 1'b0;
      vif[n].sof_gbe[0] = 1'b0;
      vif[n].sof_phase[0] = 5'h0;
      line_track_speed(n, 0, gbe);
      line_sof_accepted(n, frame, frame.sof_true[n], sampled, stamp, 5'(code), gbe);
      line_fpu(n, frame);
    end
  end
  frame.pending--;
endtask

// Follow the speed each port had last, which sets SPEED_CHANGED on a change
function automatic void line_track_speed(int n, int port, bit gbe);
  if (!GBE_EN || port >= 2) return;
  if (port_gbe_known[n][port] && port_gbe_last[n][port] != gbe) speed_changed[n][port] = 1'b1;
  port_gbe_known[n][port] = 1'b1;
  port_gbe_last[n][port] = gbe;
endfunction

// Stale-delay event in clock edge_number, remembered once DELAY has been written
function automatic void line_stale_event(int n, longint unsigned edge_number);
  if (!RING_EN || !delay_known[n]) return;
  delay_stale[n] = 1'b1;
  stale_edge[n] = edge_number;
endfunction

// Port-0 start of frame: the frame's stamp, the orientation it puts in force,
// and port 1's capture for it
function automatic void line_sof_accepted(int n, line_frame frame, real t_true, longint unsigned sampled,
                                          systime_t stamp, bit [4:0] code, bit gbe);
  if (end_edge_last[n] != 0 && int'(sampled - end_edge_last[n]) < end_to_sof_min[n])
    end_to_sof_min[n] = int'(sampled - end_edge_last[n]);
  frame.sof_true[n] = t_true;
  frame.sof_edge[n] = sampled;
  frame.sof_time[n] = stamp;
  frame.sof_code[n] = code;
  frame.sof_gbe[n] = gbe;
  frame.sof_seen[n] = 1'b1;

  // Take RING in force, which is a stale event when it changes
  if (RING_EN) begin
    if (rev_reg[n] != rev_active[n]) line_stale_event(n, sampled);
    rev_active[n] = rev_reg[n];
  end

  // A reversed port takes its last start of frame since the previous one
  if (rev_active[n][1]) begin
    if (window_seen[n]) begin
      frame.back_time[n] = window_time[n];
      frame.back_code[n] = window_code[n];
      frame.back_gbe[n] = window_gbe[n];
      frame.back_seen[n] = 1'b1;
      frame.back_rev[n] = 1'b1;
    end
    open_forward[n] = 1'b0;
  end else begin
    open_forward[n] = 1'b1;
  end
  window_seen[n] = 1'b0;
  open_frame[n] = frame;
endfunction

// Port-1 start of frame: a forward port takes the first after port 0, and the
// window keeps the last for a reversed port
function automatic void line_port1_event(int n, systime_t stamp, bit [4:0] code, bit gbe);
  if (open_forward[n] && open_frame[n] != null) begin
    open_frame[n].back_time[n] = stamp;
    open_frame[n].back_code[n] = code;
    open_frame[n].back_gbe[n] = gbe;
    open_frame[n].back_seen[n] = 1'b1;
    open_frame[n].back_rev[n] = 1'b0;
    open_forward[n] = 1'b0;
  end
  window_seen[n] = 1'b1;
  window_time[n] = stamp;
  window_code[n] = code;
  window_gbe[n] = gbe;
endfunction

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
  frame.data[frame.copy_of[n]][position] = vif[n].dg_rdata;
endtask

// Differences dropped at a frame end, as DG_STATUS bits: the speed recorded
// with DELAY, the circulating mark against the orientation, and the stale flag
function automatic bit [10:0] line_drops(int n, line_frame frame);
  bit [10:0] bits;
  bits = '0;
  if (!frame.ref_write[n]) return bits;
  bits[DG_SPEED] = line_speed_drop(n, frame);
  if (RING_EN) begin
    if (GBE_EN && delay_known[n] && rev_active[n][1] && port_gbe_last[n][1] != delay_gbe_port1[n])
      bits[DG_SPEED] = 1'b1;
    bits[DG_CIRC] = frame.circ[n] != (rev_active[n] != 3'b000);
    bits[DG_OLD_DELAY] = delay_stale[n];
  end
  return bits;
endfunction

// Frame-processing unit: byte slots from the port-0 start of frame, then the
// good frame end with the frame's circulating mark
task automatic line_fpu(int n, line_frame frame);
  longint unsigned end_edge;
  int              copy;
  bit              armed;
  bit              ring_staged;
  bit [7:0]        ring_byte;
  bit [7:0]        time_bytes;
  copy = frame.copy_of[n];
  armed = 1'b0;
  ring_staged = 1'b0;
  ring_byte = '0;
  time_bytes = '0;
  foreach (frame.dgs[d]) begin
    line_datagram dg = frame.dgs[d];
    if (!dg.rd[n] && !dg.wr[n]) continue;
    for (int i = 0; i < dg.len; i++) begin
      int              position;
      longint unsigned slot;
      logic [11:0]     addr;
      position = dg.first_byte + i;
      slot = line_byte_slot(frame, n, position);
      addr = dg.addr + 12'(i);
      clk_rst[n].before_edge(slot);
      vif[n].dg_valid = 1'b1;
      vif[n].dg_addr = addr;
      vif[n].dg_read = dg.rd[n];
      vif[n].dg_write = dg.wr[n];
      vif[n].dg_wdata = frame.data[copy][position];
      if (dg.wr[n] && i < 8) frame.written[n][8*i+:8] = frame.data[copy][position];

      // Note what the written byte does: a measurement starts two clocks
      // after the first arm byte, RING is staged, system time is collected
      if (dg.wr[n]) begin
        if (addr >= REG_RX_ARM && addr < REG_RX_ARM + 12'h4 && !armed) begin
          arm_edge[n] = slot + 2;
          armed = 1'b1;
        end
        if (addr == REG_RING) begin
          ring_byte = frame.data[copy][position];
          ring_staged = 1'b1;
        end
        if (addr >= REG_SYSTIME_LO && addr < REG_SYSTIME_LO + 12'h8)
          time_bytes[addr-REG_SYSTIME_LO] = 1'b1;
      end
      @(negedge vif[n].clk);
      vif[n].dg_valid = 1'b0;
      vif[n].dg_read = 1'b0;
      vif[n].dg_write = 1'b0;
      vif[n].dg_wdata = 8'h00;

      // Gigabit bytes come 4 or 5 clocks apart, before the read data returns
      if (dg.rd[n]) begin
        automatic longint unsigned read_slot = slot;
        automatic logic [11:0] read_addr = addr;
        automatic int read_position = position;
        fork
          line_fpu_read(n, frame, read_slot, read_addr, read_position);
        join_none
      end
    end
  end

  // Decide the drops of a complete reference write with the state at the frame end
  frame.ref_write[n] = time_bytes == 8'hFF || time_bytes == 8'h0F;
  frame.drop_bits[n] = line_drops(n, frame);
  dg_sticky[n] |= frame.drop_bits[n];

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
    vif[n].dg_frame_circ = frame.circ[n];
    @(negedge vif[n].clk);

    // Count the lag in the node's own clocks
    lag = (edge_last[n] - t_last) / (edge_last[n] - edge_prev[n]);
    if (lag > end_lag_max[n]) end_lag_max[n] = lag;
  end else begin
    end_edge = line_byte_slot(frame, n, frame.end_byte);
    clk_rst[n].before_edge(end_edge);
    vif[n].dg_frame_end = 1'b1;
    vif[n].dg_frame_ok = 1'b1;
    vif[n].dg_frame_circ = frame.circ[n];
    @(negedge vif[n].clk);
  end
  vif[n].dg_frame_end = 1'b0;
  vif[n].dg_frame_ok = 1'b0;
  vif[n].dg_frame_circ = 1'b0;
  end_edge_last[n] = end_edge;

  // Commit RING at the good frame end; bits of ports that are not built stay clear
  if (RING_EN && ring_staged)
    for (int k = 1; k < 4; k++) rev_reg[n][k] = ring_byte[k] && k < NUM_PORTS;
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

// Note where a copy is processed: its place in the copy, the circulating mark,
// and whether the reference came before it
function automatic void line_note_processing(line_frame frame, int n, int copy, real t_true, bit marked,
                                             inout int place);
  frame.processes[n] = 1'b1;
  frame.copy_of[n] = copy;
  frame.order[n] = place;
  frame.circ[n] = marked;
  frame.after_ref[n] = n != 0 && frame.copy_of[0] == copy && frame.order[0] < place;
  frame.sof_true[n] = t_true;
  place++;
endfunction

// Follow one copy from its master port until it returns to one. A port that
// the copy enters sees it at its true arrival time. A node processes a copy
// that enters on port 0, or one that enters on port 1 and loops at a closed
// port 0, which marks it circulating.
task automatic line_walk(line_frame frame, int copy, real t_sent);
  int  n;
  bit  on_port1;
  bit  marked;
  int  place;
  real t;
  int  length;
  length = frame.end_byte;
  place = 0;
  marked = 1'b0;
  if (copy == 0) begin
    if (!line_link_up(0)) return;
    n = 0;
    on_port1 = 1'b0;
    t = t_sent + line_cable_ns(0);
  end else begin
    if (!line_link_up(NODES)) return;
    n = NODES - 1;
    on_port1 = 1'b1;
    t = t_sent + line_cable_ns(NODES);
  end

  for (int hop = 0; hop < 4 * NODES; hop++) begin
    automatic int node = n;
    automatic real arrive = t;
    if (!on_port1) begin
      automatic bit gbe = line_link_gbe(node);
      line_note_processing(frame, node, copy, arrive, marked, place);
      frame.pending++;
      fork
        line_phy_event(node, 0, arrive, gbe, frame);
      join_none
      if (line_link_up(n + 1)) begin
        t += line_out_ns(n, length) + line_cable_ns(n + 1);
        if (n == NODES - 1) begin
          frame.back_port[copy] = 1;
          frame.t_back[copy] = t;
          return;
        end
        n++;
      end else begin
        t += line_turn_ns(n, length) + line_cable_ns(n);
        if (n == 0) begin
          frame.back_port[copy] = 0;
          frame.t_back[copy] = t;
          return;
        end
        n--;
        on_port1 = 1'b1;
      end
    end else begin
      automatic bit gbe = line_link_gbe(node + 1);
      automatic bit looped = !line_link_up(node);
      if (looped) begin
        marked = 1'b1;
        t += real'(LOOP_CLOCKS) * TICK_NS / (1.0 + osc_ppm[n] * 1.0e-6);
        line_note_processing(frame, node, copy, t, marked, place);
      end
      if (NUM_PORTS > 1 || looped) begin
        frame.pending++;
        fork
          line_phy_event(node, 1, arrive, gbe, frame, looped);
        join_none
      end
      if (!looped) begin
        t += line_back_ns(n, length) + line_cable_ns(n);
        if (n == 0) begin
          frame.back_port[copy] = 0;
          frame.t_back[copy] = t;
          return;
        end
        n--;
      end else begin
        t += line_looped_ns(n, length) + line_cable_ns(n + 1);
        if (n == NODES - 1) begin
          frame.back_port[copy] = 1;
          frame.t_back[copy] = t;
          return;
        end
        n++;
        on_port1 = 1'b0;
      end
    end
  end
  $fatal(1, "frame %0d: copy %0d found no way back to the master", frame.cycle, copy);
endtask

// Send a frame at t_sent out of the master's first port, and out of its second
// port too while the ring is cabled and that port's link is up
task automatic line_send(line_frame frame, real t_sent);
  frame.t_sent = t_sent;
  line_walk(frame, 0, t_sent);
  if (ring_on && master_b_up) line_walk(frame, 1, t_sent);
endtask

// Wait for every node that processes the frame to end it
task automatic line_wait_frame(line_frame frame);
  foreach (frame.ended[n]) if (frame.processes[n]) wait (frame.ended[n]);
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

  // Levels of the cabled links from the start, so that reset records them
  for (int n = 0; n < NODES; n++) begin
    link_level[n] = line_link_levels(n);
    vif[n].link = link_level[n];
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
    rfwd_reg[n] = '0;
    rfwd_tag[n] = 2'b00;
    rev_reg[n] = '0;
    rev_active[n] = '0;
    link_changed[n] = '0;
    delay_stale[n] = 1'b0;
    stale_edge[n] = 0;
    arm_edge[n] = 0;
    delay_gbe_port1[n] = 1'b0;
    dg_sticky[n] = '0;
    open_frame[n] = null;
    open_forward[n] = 1'b0;
    window_seen[n] = 1'b0;
    ring_write_pending[n] = 1'b0;
    drops_circ[n] = 0;
    drops_old_delay[n] = 0;
    drops_speed[n] = 0;
  end
  last_frame = null;
  next_cycle = 0;
endtask

// Drive a node's link levels at its next falling edge, and follow LINK and the
// stale-delay events of the changes
task automatic line_set_link(int n, bit [3:0] level);
  longint unsigned edge_number;
  bit      [3:0] change;
  @(negedge vif[n].clk);
  edge_number = vif[n].cycle + 1;
  change = level ^ link_level[n];
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!change[p]) continue;
    if (RING_EN) link_changed[n][p] = 1'b1;
    if (p == 0 || (p < 4 && rev_active[n][p])) line_stale_event(n, edge_number);
  end
  link_level[n] = level;
  vif[n].link = level;
endtask

// Apply the cable state to every node's links
task automatic line_update_links();
  for (int n = 0; n < NODES; n++) begin
    automatic int node = n;
    automatic bit [3:0] level = line_link_levels(n);
    if (level != link_level[node]) begin
      fork
        line_set_link(node, level);
      join_none
    end
  end
  #(2.0 * TICK_NS + 0.1);
endtask

// Forwarding constant of port 1 and its speed tag, for the measurement frame
task automatic line_write_forwarding(int n);
  bit [1:0] tag;
  fwd_reg[n] = 32'(longint'(line_down_ns(n, MIN_END_BYTE) * 256.0));
  tag = {line_port_gbe(n, 1), line_port_gbe(n, 0)};
  line_write(n, REG_FWD1, fwd_reg[n]);

  // In a ring, RFWD1 is the time from port 1 back out of port 0, with the same tag
  if (ring_on) begin
    rfwd_reg[n] = 32'(longint'(line_back_ns(n, MIN_END_BYTE) * 256.0));
    line_write(n, REG_RFWD1, rfwd_reg[n]);
    if (!RING_EN || !LOOP_DIFF_EN) rfwd_reg[n] = '0;
  end

  // Leave the tags at their reset value on a line without gigabit links
  if (line_any_gbe() || fwd_tag[n] != 2'b00) begin
    line_write(n, REG_FWD_SPEED, ring_on ? {22'h0, tag, 6'h0, tag} : 32'(tag));
    fwd_tag[n] = (GBE_EN && LOOP_DIFF_EN) ? tag : 2'b00;
    rfwd_tag[n] = (GBE_EN && LOOP_DIFF_EN && RING_EN && ring_on) ? tag : 2'b00;
  end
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
  port1_back = line_link_up(n + 1) && NUM_PORTS > 1 && LOOP_DIFF_EN;

  // Port 0
  t0 = line_sof_ts(frame.sof_time[n], frame.sof_gbe[n], frame.sof_code[n]);
  local0 = t0 - ts_t'(offset_reg[n] * 256);
  chk.check_eq($sformatf("node %0d frame %0d: RX0", n, m), rx0, local0[TS_W-1:8]);
  chk.check_eq($sformatf("node %0d frame %0d: RX_FRAC port 0", n, m), frac[7:0], local0[7:0]);

  // Port 1 and the loop difference, which a tag mismatch leaves unchanged. A
  // reversed capture forms the difference the other way round with RFWD1.
  mismatch = 1'b0;
  if (port1_back) begin
    chk.check(frame.back_seen[n], $sformatf("node %0d frame %0d: port 1 has a start of frame for the frame", n, m));
    t1 = {frame.back_time[n].ns[31:0], frame.back_time[n].frac[31:24]} -
        40'(line_sof_correction(frame.back_gbe[n], frame.back_code[n]));
    local1 = t1 - 40'(offset_reg[n] * 256);
    chk.check_eq($sformatf("node %0d frame %0d: RX1", n, m), rx1, local1[39:8]);
    chk.check_eq($sformatf("node %0d frame %0d: RX_FRAC port 1", n, m), frac[15:8], local1[7:0]);
    if (frame.back_rev[n]) begin
      mismatch = rfwd_tag[n] != {line_port_gbe(n, 1), line_port_gbe(n, 0)};
      span = t0[39:0] - t1;
      loop_value = longint'(signed'(span)) - longint'(rfwd_reg[n]);
    end else begin
      mismatch = fwd_tag[n] != {line_port_gbe(n, 1), line_port_gbe(n, 0)};
      span = t1 - t0[39:0];
      loop_value = longint'(signed'(span)) - longint'(fwd_reg[n]);
    end
    if (loop_value > 64'sh7FFF_FFFF) loop_expected = 32'h7FFF_FFFF;
    else if (loop_value < -64'sh8000_0000) loop_expected = 32'h8000_0000;
    else loop_expected = 32'(loop_value);
    if (mismatch) loop_expected = loop_reg_last[n];
    chk.check_eq($sformatf("node %0d frame %0d: %s LOOP1%s", n, m, frame.back_rev[n] ? "reversed" : "forward",
                           mismatch ? " kept on a tag mismatch" : ""), loop_seen, loop_expected);
    if (mismatch) tag_mismatch[n][1] = 1'b1;
  end

  // Status: valid ports, their speeds, and the sticky speed bits
  status_expected = '0;
  status_expected[8] = 1'b1;
  status_expected[16] = line_port_gbe(n, 0);
  if (port1_back) begin
    status_expected[9] = 1'b1;
    status_expected[17] = line_port_gbe(n, 1);
    status_expected[29] = frame.back_rev[n];
  end
  status_expected[23:21] = tag_mismatch[n][3:1];
  status_expected[27:24] = speed_changed[n];
  status_mask = 32'hFFFF_FFFE;
  chk.check_eq($sformatf("node %0d frame %0d: RX_STATUS without DONE", n, m), status & status_mask,
               status_expected);
endfunction

// One armed frame on every node, read back once every port has seen it. A
// frame in the middle of the last cycle shares that cycle with its frame.
task automatic line_measure_frame(int m, output logic [31:0] loop_seen[NODES],
                                  output longint local_ts[NODES], output real t_sent, input bit half = 1'b0);
  line_frame    frame;
  line_datagram dg;
  logic [63:0]  rx0   [NODES];
  logic [31:0]  rx1   [NODES];
  logic [31:0]  frac  [NODES];
  logic [31:0]  status[NODES];
  logic [31:0]  loop  [NODES];
  if (half) line_wait_until(t_first_cycle + (real'(next_cycle) - 0.5) * real'(cycle_ns));
  else line_begin_cycle(next_cycle);
  frame = new(next_cycle);
  dg = frame.add(REG_RX_ARM, 4, 64'h0);
  foreach (dg.wr[n]) dg.wr[n] = 1'b1;
  t_sent = $realtime;
  line_send(frame, t_sent);
  line_wait_frame(frame);
  wait (frame.pending == 0);
  measured_frame = frame;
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
  if (!half) next_cycle++;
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
    delay_gbe_port1[n] = port_gbe_known[n][1] && port_gbe_last[n][1];
    delay_known[n] = 1'b1;
    if (with_offset) offset_reg[n] = offset_ns[n];

    // The commit clears the stale flag only after a measurement that started
    // after the last event, in a frame opened after that measurement started
    if (arm_edge[n] > stale_edge[n] && frame.sof_edge[n] > arm_edge[n]) delay_stale[n] = 1'b0;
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
