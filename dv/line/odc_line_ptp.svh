// Otley-DC line PTP stack

// Reference clock, its pulse train and the host loop
localparam longint PTP_PULSE_NS = 31250;
localparam logic [63:0] PTP_EPOCH_NS = 64'd1_766_000_000_000_000_000;
localparam real PTP_REF_PPM = 150.0;
localparam real PTP_WIDTH_NS = 10000.0;
localparam real PTP_READ_AFTER_NS = 1000.0;
localparam int PTP_FREQ_PULSES = 8;
localparam real PTP_KP = 0.7;
localparam real PTP_KI = 0.1;
localparam real PTP_LOCK_NS = 2.0;
localparam int PTP_LOCK_PULSES = 50;
localparam int PTP_MIN_PULSES = 1500;
localparam real PTP_RMS_NS = 0.5;
localparam real PTP_PEAK_NS = 1.5;
localparam int PTP_EDGE_SAMPLES = 4;
localparam real PTP_ARM_AFTER_NS = 20000.0;
localparam real PTP_MIN_PAIR_SHARE = 0.9;

// Trim LSBs for a rate change of one ns per pulse period
localparam real PTP_LSB_PER_NS = 1.875 * 4294967296.0 / real'(PTP_PULSE_NS);
localparam logic [95:0] PTP_NOMINAL_INC = {64'd1, NOMINAL_FRAC};

// LATCH_STATUS and PAIR_STATUS bits of slot 0 and the pair
localparam int LS_NEW0 = 0;
localparam int LS_OVERRUN0 = 4;
localparam int LS_STEPPED0 = 12;
localparam int LS_DOMAIN0 = 16;
localparam int PS_ARMED = 0;
localparam int PS_VALID = 1;
localparam int PS_STALE = 2;
localparam int PS_MODE = 3;
localparam int PS_TRIGGER = 4;

// One span of the counter model: from clock start on, P(start) = value and
// every clock adds the increment of trim
typedef struct {
  longint unsigned    start;
  logic [95:0]        value;
  logic signed [31:0] trim;
} ptp_span_t;

int ptp_node = -1;
bit ptp_go;
bit ptp_start;
bit ptp_stop;
int ptp_threads_done;
ptp_span_t ptp_spans[$];
logic signed [31:0] ptp_trim_held;
longint unsigned ptp_step_clocks[$];

// Reference clock, with pulse m at reference time PTP_EPOCH_NS + m pulses and
// true time ptp_t0 + m pulses / rate
real ptp_rate;
real ptp_t0;
longint unsigned ptp_pulse_clock[int];
int ptp_pulse_code[int];
int ptp_pulses_sent;

// Figures of the host loop
int ptp_lock_pulse;
int ptp_pulses_used;
real ptp_sum_sq;
real ptp_peak;
int ptp_edge_count;
real ptp_edge_sum_sq;
real ptp_edge_peak;
int ptp_pairs_checked;
int ptp_stamps_checked;
real ptp_pairs_from;

// Counter model
function automatic logic [95:0] ptp_increment(logic signed [31:0] trim);
  return PTP_NOMINAL_INC + {{64{trim[31]}}, trim};
endfunction

function automatic logic [95:0] ptp_model_at(longint unsigned clock);
  for (int i = ptp_spans.size() - 1; i >= 0; i--) begin
    logic [95:0] ticks;
    if (ptp_spans[i].start > clock) continue;
    ticks = 96'(clock - ptp_spans[i].start);
    return ptp_spans[i].value + ticks * ptp_increment(ptp_spans[i].trim);
  end
  $fatal(1, "PTP model asked for clock %0d before its first load", clock);
endfunction

function automatic void ptp_add_span(longint unsigned start, logic [95:0] value,
                                     logic signed [31:0] trim);
  ptp_span_t span;
  if (ptp_spans.size() != 0 && ptp_spans[$].start > start)
    $fatal(1, "PTP model span at clock %0d before the last one at %0d", start, ptp_spans[$].start);
  span.start = start;
  span.value = value;
  span.trim  = trim;
  ptp_spans.push_back(span);
endfunction

// Saturate a trim as a PTP_TRIM write does
function automatic logic signed [31:0] ptp_saturate(longint value);
  if (value > TRIM_CLAMP_MAX) return TRIM_CLAMP_MAX;
  if (value < -TRIM_CLAMP_MAX) return -TRIM_CLAMP_MAX;
  return 32'(value);
endfunction

// Follow each command of the host in the clock its write is on the register path
function automatic void ptp_model_trim(longint unsigned path, logic [31:0] written);
  ptp_trim_held = ptp_saturate(longint'(signed'(written)));
  ptp_add_span(path + 1, ptp_model_at(path + 1), ptp_trim_held);
endfunction

function automatic void ptp_model_load(longint unsigned path, logic [63:0] load_ns);
  ptp_add_span(path + 3, {load_ns, 32'h0}, ptp_trim_held);
  ptp_step_clocks.push_back(path + 3);
endfunction

function automatic void ptp_model_step(longint unsigned path, logic [63:0] step_ns);
  if (step_ns == 64'd0) return;
  ptp_add_span(path + 3, ptp_model_at(path + 3) + {step_ns, 32'h0}, ptp_trim_held);
  ptp_step_clocks.push_back(path + 3);
endfunction

// PAIR_STATUS bits [4:0]
function automatic logic [4:0] ptp_pair_status(bit armed, bit valid, bit stale, bit mode,
                                               bit trigger);
  logic [4:0] value;
  value[PS_ARMED] = armed;
  value[PS_VALID] = valid;
  value[PS_STALE] = stale;
  value[PS_MODE] = mode;
  value[PS_TRIGGER] = trigger;
  return value;
endfunction

// Whether a PTP step strobe falls in clocks first to last
function automatic bit ptp_stepped_between(longint unsigned first, longint unsigned last);
  foreach (ptp_step_clocks[i]) begin
    if (ptp_step_clocks[i] >= first && ptp_step_clocks[i] <= last) return 1'b1;
  end
  return 1'b0;
endfunction

// Register access of the PTP stack, sharing the node's APB with the line's own
// accesses, and the clock in which it was on the register path
task automatic ptp_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output longint unsigned path);
  apb_result_t result;
  apb_lock[ptp_node].get(1);
  apb[ptp_node].access(write, addr, wdata, 4'hF, result);
  apb_lock[ptp_node].put(1);
  chk.check(result.completed && result.slverr === 1'b0 && (write || !$isunknown(result.rdata)),
            $sformatf(
            "node %0d PTP stack %s 0x%03h completed without error",
            ptp_node,
            write ? "write" : "read",
            addr
            ));
  rdata = result.rdata;
  path  = result.done_edge - 1;
endtask

task automatic ptp_read(logic [11:0] addr, output logic [31:0] data, output longint unsigned path);
  ptp_access(1'b0, addr, '0, data, path);
endtask

task automatic ptp_write(logic [11:0] addr, logic [31:0] data, output longint unsigned path);
  logic [31:0] unused;
  ptp_access(1'b1, addr, data, unused, path);
endtask

task automatic ptp_write_trim(logic signed [31:0] trim);
  longint unsigned path;
  ptp_write(REG_PTP_TRIM, trim, path);
  ptp_model_trim(path, trim);
endtask

task automatic ptp_write_step(logic [63:0] step_ns);
  longint unsigned path;
  ptp_write(REG_PTP_STEP_LO, step_ns[31:0], path);
  ptp_write(REG_PTP_STEP_HI, step_ns[63:32], path);
  ptp_model_step(path, step_ns);
endtask

task automatic ptp_write_load(logic [63:0] load_ns);
  longint unsigned path;
  ptp_write(REG_PTP_LOAD_LO, load_ns[31:0], path);
  ptp_write(REG_PTP_LOAD_HI, load_ns[63:32], path);
  ptp_model_load(path, load_ns);
endtask

// Reference time of a true instant, as ns after the epoch
function automatic real ptp_reference_ns(real t_true);
  return (t_true - ptp_t0) * ptp_rate;
endfunction

function automatic real ptp_pulse_true(int m);
  return ptp_t0 + real'(m) * real'(PTP_PULSE_NS) / ptp_rate;
endfunction

// Error of a PTP time against the reference time of the same instant
function automatic real ptp_error_ns(logic [95:0] ptp_time, real reference_ns);
  return line_time_ns(ptp_time - {PTP_EPOCH_NS, 32'h0}) - reference_ns;
endfunction

// LATCH converter of the steered node: a pin change at t_true is sampled at
// the first edge E after it with code floor(lead / step), and reaches input 0
// LATCH_LATENCY clocks later
task automatic ptp_latch_change(real t_true, bit level, output longint unsigned clock,
                                output int code);
  real lead;
  real period;
  int  n;
  n = ptp_node;
  line_wait_until(t_true);
  @(posedge vif[n].clk);
  period = edge_last[n] - edge_prev[n];
  lead   = edge_last[n] - t_true;
  code   = $floor(lead * 16.0 / period);
  if (code > 15) code = 15;
  if (code < 0) code = 0;
  repeat (LATCH_LATENCY - 1) @(posedge vif[n].clk);
  @(negedge vif[n].clk);
  vif[n].latch[0] = level;
  vif[n].latch_fine[0] = 4'(code);
  clock = vif[n].cycle + 1;
  if (!FINE_EN) code = 8;
endtask

// Pulse train of the reference clock
task automatic ptp_pulses();
  for (int m = 0; !ptp_stop; m++) begin
    longint unsigned clock;
    int code;
    ptp_latch_change(ptp_pulse_true(m), 1'b1, clock, code);
    ptp_pulse_clock[m] = clock;
    ptp_pulse_code[m] = code;
    ptp_pulses_sent = m + 1;
    ptp_latch_change(ptp_pulse_true(m) + PTP_WIDTH_NS, 1'b0, clock, code);
  end
  ptp_threads_done++;
endtask

// Read the rising stamp of pulse m and check it against the counter model
task automatic ptp_read_stamp(int m, output ts_t ts);
  logic            [31:0] status;
  logic            [31:0] low;
  logic            [31:0] high;
  logic            [31:0] frac;
  longint unsigned        path;
  longint unsigned        clock;
  logic            [95:0] at_edge;
  ts_t                    expected;
  bit                     stepped;
  clock = ptp_pulse_clock[m];
  ptp_read(REG_LATCH_STATUS, status, path);
  ptp_read(REG_LATCH0_RISE_LO, low, path);
  ptp_read(REG_LATCH0_RISE_HI, high, path);
  ptp_read(REG_LATCH_FRAC, frac, path);
  ptp_write(REG_LATCH_STATUS, 32'(1) << LS_NEW0, path);
  ts = {high, low, frac[7:0]};

  // Compare with the model's PTP time in the clock of the edge
  at_edge = ptp_model_at(clock);
  expected = {at_edge[95:32], at_edge[31:24]} - ts_t'(LATCH_LATENCY * TICK_TS + FINE_STEP_TS *
                                                      ptp_pulse_code[m] + HALF_STEP_TS);
  chk.check_eq($sformatf(
               "node %0d pulse %0d: PTP stamp of the edge in clock %0d, code %0d",
               ptp_node,
               m,
               clock,
               ptp_pulse_code[m]
               ), ts, expected);
  chk.check(status[LS_NEW0] && status[LS_DOMAIN0] && !status[LS_OVERRUN0], $sformatf(
            "node %0d pulse %0d: LATCH_STATUS 0x%05h has NEW, DOMAIN and no OVERRUN of slot 0",
            ptp_node,
            m,
            status
            ));

  // Check STEPPED only where the landing clock cannot change it
  stepped = ptp_stepped_between(clock + 1, clock + 42);
  if (!stepped || ptp_stepped_between(clock + 1, clock + 4))
    chk.check(status[LS_STEPPED0] == stepped, $sformatf(
              "node %0d pulse %0d: STEPPED of slot 0 is %0d, expected %0d",
              ptp_node,
              m,
              status[LS_STEPPED0],
              stepped
              ));
  ptp_stamps_checked++;
endtask

// Sample the model's PTP time at node clock edges against the reference clock
task automatic ptp_sample_edges(int m, bit counted);
  for (int j = 0; j < PTP_EDGE_SAMPLES; j++) begin
    real error_ns;
    real magnitude;
    line_wait_until(ptp_pulse_true(m
                    ) + (real'(j) + 0.5) * real'(PTP_PULSE_NS) / real'(PTP_EDGE_SAMPLES));
    @(posedge vif[ptp_node].clk);
    error_ns =
        ptp_error_ns(ptp_model_at(vif[ptp_node].cycle + 1), ptp_reference_ns(edge_last[ptp_node]));
    if (!counted) continue;
    magnitude = (error_ns < 0.0) ? -error_ns : error_ns;
    ptp_edge_sum_sq += error_ns * error_ns;
    ptp_edge_count++;
    if (magnitude > ptp_edge_peak) ptp_edge_peak = magnitude;
  end
endtask

// Host loop: load, estimate the rate from the first stamps, step once, then a
// PI loop on the stamp errors, one trim write per pulse
task automatic ptp_stack();
  ts_t             ts;
  ts_t             first_ts;
  real             error_ns;
  real             integral;
  real             trim_value;
  int              quiet;
  longint unsigned path;
  int              m;

  // Put LATCH input 0 in the PTP domain, continuous, and set the time roughly
  ptp_write(REG_PTP_CTRL, 32'h1, path);
  line_write(ptp_node, REG_LATCH_CTRL, 32'h1);
  ptp_write_load(PTP_EPOCH_NS - 64'd25_000 + 64'd1_234);
  ptp_t0   = $realtime + 20_000.0 + real'($urandom_range(999_999)) / 1000.0;
  ptp_rate = (1.0 + osc_nominal[ptp_node] * 1.0e-6) * (1.0 + PTP_REF_PPM * 1.0e-6);
  chk.note($sformatf(
           "node %0d: PTP stack on, reference clock %.3f ppm against the node's oscillator, pulse every %0d ns",
           ptp_node,
           PTP_REF_PPM,
           PTP_PULSE_NS
           ));
  ptp_start = 1'b1;
  fork
    ptp_pulses();
  join_none

  integral = 0.0;
  quiet = 0;
  for (m = 0; !ptp_stop; m++) begin
    bit locked;
    line_wait_until(ptp_pulse_true(m) + PTP_READ_AFTER_NS);
    if (m >= ptp_pulses_sent) $fatal(1, "pulse %0d not sent before its read", m);
    ptp_read_stamp(m, ts);
    error_ns = real'(longint'(signed'(ts - {PTP_EPOCH_NS + 64'(m) * 64'(PTP_PULSE_NS), 8'h00}))) / 256.0;

    // Set the rate from the first stamps, then step off the error once
    if (m == 0) first_ts = ts;
    if (m == PTP_FREQ_PULSES) begin
      real ratio;
      ratio = real'(longint'(signed'(ts - first_ts))) / 256.0 / real'(PTP_FREQ_PULSES * PTP_PULSE_NS);
      integral = (1.875 * 4294967296.0 + real'(ptp_trim_held)) / ratio - 1.875 * 4294967296.0;
      ptp_write_trim(ptp_saturate(longint'(integral)));
      ptp_write_step(64'(-longint'(error_ns)));
      chk.note($sformatf(
               "node %0d pulse %0d: PTP error %.3f ns, rate %.3f ppm off; trim %0d and step %0d ns",
               ptp_node,
               m,
               error_ns,
               (ratio - 1.0) * 1.0e6,
               ptp_trim_held,
               -longint'(error_ns)
               ));
    end else if (m > PTP_FREQ_PULSES) begin
      integral -= PTP_KI * PTP_LSB_PER_NS * error_ns;
      trim_value = integral - PTP_KP * PTP_LSB_PER_NS * error_ns;
      ptp_write_trim(ptp_saturate(longint'(trim_value)));
    end

    // Declare the lock after a run of small errors, and count from the next pulse on
    locked = ptp_lock_pulse >= 0;
    if (locked) begin
      real magnitude = (error_ns < 0.0) ? -error_ns : error_ns;
      ptp_sum_sq += error_ns * error_ns;
      ptp_pulses_used++;
      if (magnitude > ptp_peak) ptp_peak = magnitude;
    end else if (m > PTP_FREQ_PULSES) begin
      quiet = (error_ns < PTP_LOCK_NS && error_ns > -PTP_LOCK_NS) ? quiet + 1 : 0;
      if (quiet >= PTP_LOCK_PULSES) begin
        ptp_lock_pulse = m;
        chk.note($sformatf("node %0d: PTP loop locked at pulse %0d", ptp_node, m));
      end
    end
    if (m % 200 == 0)
      chk.note(
          $sformatf(
          "node %0d pulse %0d: PTP error %.3f ns, trim %0d", ptp_node, m, error_ns, ptp_trim_held));
    ptp_sample_edges(m, locked);
  end
  ptp_threads_done++;
endtask

// SYNC0 pairs, armed 20 us after each SYNC0 edge and taken at the next one
task automatic ptp_pairs();
  int  n;
  real t_rise;
  n = ptp_node;
  wait (ptp_start);
  @(posedge vif[n].sync0);
  t_rise = $realtime;
  ptp_pairs_from = t_rise;
  while (!ptp_stop) begin
    logic            [31:0] status;
    logic            [31:0] sys_low;
    logic            [31:0] sys_high;
    logic            [31:0] ptp_low;
    logic            [31:0] ptp_high;
    logic            [31:0] frac;
    logic            [31:0] trim;
    longint unsigned        path;
    longint unsigned        status_path;
    longint unsigned        arm_clock;
    longint unsigned        capture;
    longint unsigned        taken_at;
    logic            [63:0] now_ns;
    logic            [63:0] target;
    logic            [95:0] ptp_time;
    logic            [71:0] above;
    systime_t               sys_time;

    // Arm between two edges, and find the target of the next edge
    line_wait_until(t_rise + PTP_ARM_AFTER_NS);
    if (ptp_stop) break;
    ptp_write(REG_PAIR_ARM, 32'(PAIR_SYNC0), arm_clock);
    now_ns = node_time[n].ns;
    target = sync_start[n] + ((now_ns - sync_start[n]) / 64'(sync_cycle[n]) + 64'd1) * 64'(sync_cycle[n]);
    ptp_read(REG_PAIR_STATUS, status, path);
    status[PS_TRIGGER] = 1'b0;
    chk.check(status[4:0] == ptp_pair_status(1'b1, 1'b0, 1'b0, PAIR_SYNC0, 1'b0), $sformatf(
              "node %0d: PAIR_STATUS 0x%02h after a SYNC0 arm is ARMED with MODE SYNC0 (TRIGGER not compared)",
              n,
              status
              ));

    // Take the capture clock, the first clock of the rise at the pin
    @(posedge vif[n].sync0);
    t_rise = $realtime;
    @(posedge vif[n].clk);
    capture  = vif[n].cycle + 1;
    sys_time = node_time[n];
    chk.check(vif[n].sync0 === 1'b1 && capture > arm_clock, $sformatf(
              "node %0d: SYNC0 rise in clock %0d after the arm in clock %0d", n, capture, arm_clock
              ));
    clk_rst[n].clocks(4);

    // Read the pair and check it against the model and the target
    ptp_read(REG_PAIR_STATUS, status, status_path);
    ptp_read(REG_PAIR_SYS_LO, sys_low, path);
    ptp_read(REG_PAIR_SYS_HI, sys_high, path);
    ptp_read(REG_PAIR_PTP_LO, ptp_low, path);
    ptp_read(REG_PAIR_PTP_HI, ptp_high, path);
    ptp_read(REG_PAIR_FRAC, frac, path);
    ptp_time = ptp_model_at(capture);
    above = {sys_high, sys_low, frac[7:0]} - {target, 8'h00};
    chk.check(
        status[4:0] == ptp_pair_status(
        1'b0, 1'b1, ptp_stepped_between(capture + 1, status_path - 1), PAIR_SYNC0, PAIR_SYNC0),
        $sformatf(
        "node %0d: PAIR_STATUS 0x%02h after the capture is VALID, TRIGGER and MODE SYNC0", n, status
        ));
    chk.check_eq($sformatf("node %0d pair at clock %0d: PAIR_PTP", n, capture), {ptp_high, ptp_low},
                 ptp_time[95:32]);
    chk.check_eq($sformatf("node %0d pair at clock %0d: PTP fraction", n, capture), frac[15:8],
                 ptp_time[31:24]);
    chk.check(!above[71] && above <= 72'(2 * TICK_TS), $sformatf(
              "node %0d pair at clock %0d: PAIR_SYS %0d.%03d ns is %0d/256 ns after the target %0d, at most two ticks",
              n,
              capture,
              {
                sys_high, sys_low
              },
              frac[7:0],
              signed'(above),
              target
              ));
    chk.check_eq($sformatf(
                 "node %0d pair at clock %0d: PAIR_SYS and its fraction are system time of that clock",
                 n,
                 capture
                 ), {sys_high, sys_low, frac[7:0]}, {sys_time.ns, sys_time.frac[31:24]});
    ptp_pairs_checked++;

    // Check PTP_TRIM against the last write and PTP_TIME against the model
    ptp_read(REG_PTP_TRIM, trim, path);
    chk.check_eq($sformatf("node %0d: PTP_TRIM read in clock %0d", n, path), trim, $unsigned(
                 ptp_trim_held));
    ptp_read(REG_PTP_TIME_LO, ptp_low, path);
    taken_at = path;
    ptp_read(REG_PTP_TIME_HI, ptp_high, path);
    ptp_read(REG_PTP_TIME_FRAC, frac, path);
    ptp_time = ptp_model_at(taken_at);
    chk.check_eq($sformatf("node %0d: PTP_TIME read in clock %0d", n, taken_at), {
                 ptp_high, ptp_low, frac}, ptp_time);

    // Check STALE against the PTP steps since the capture
    ptp_read(REG_PAIR_STATUS, status, path);
    chk.check(status[PS_STALE] == ptp_stepped_between(capture + 1, path - 1) && status[PS_VALID],
              $sformatf(
              "node %0d: PAIR_STATUS 0x%02h before the next arm, STALE expected %0d",
              n,
              status,
              ptp_stepped_between(
                  capture + 1, path - 1
              )
              ));
  end
  ptp_threads_done++;
endtask

// Start the PTP stack on the node named by +PTP_NODE once the line is up
task automatic ptp_main();
  ptp_lock_pulse = -1;
  ptp_pulses_used = 0;
  ptp_sum_sq = 0.0;
  ptp_peak = 0.0;
  ptp_edge_count = 0;
  ptp_edge_sum_sq = 0.0;
  ptp_edge_peak = 0.0;
  ptp_pairs_checked = 0;
  ptp_stamps_checked = 0;
  ptp_pulses_sent = 0;
  ptp_trim_held = 0;
  ptp_start = 1'b0;
  ptp_stop = 1'b0;
  ptp_threads_done = 0;
  if (!$value$plusargs("PTP_NODE=%d", ptp_node)) return;
  if (!PTP_EN) $fatal(1, "+PTP_NODE needs a build with PTP_EN");
  if (ptp_node < 1 || ptp_node >= NODES) $fatal(1, "+PTP_NODE=%0d names no follower", ptp_node);
  wait (ptp_go);
  fork
    ptp_stack();
    ptp_pairs();
  join_none
endtask

// Stop the stack and check its figures
task automatic ptp_finish();
  real rms;
  real edge_rms;
  int  min_pairs;
  if (ptp_node < 0) return;
  ptp_stop = 1'b1;
  wait (ptp_threads_done == 3);
  rms = (ptp_pulses_used > 0) ? $sqrt(ptp_sum_sq / real'(ptp_pulses_used)) : 1.0e9;
  edge_rms = (ptp_edge_count > 0) ? $sqrt(ptp_edge_sum_sq / real'(ptp_edge_count)) : 1.0e9;
  min_pairs = int'(PTP_MIN_PAIR_SHARE * ($realtime - ptp_pairs_from) / real'(sync_period_ns));
  chk.note($sformatf(
           "node %0d PTP: LATCH stamps %.4f ns RMS, %.4f ns peak over %0d pulses after the lock at pulse %0d",
           ptp_node,
           rms,
           ptp_peak,
           ptp_pulses_used,
           ptp_lock_pulse
           ));
  chk.note($sformatf(
           "node %0d PTP: counter model at clock edges %.4f ns RMS, %.4f ns peak over %0d edges",
           ptp_node,
           edge_rms,
           ptp_edge_peak,
           ptp_edge_count
           ));
  chk.note($sformatf(
           "node %0d PTP: %0d stamps and %0d SYNC0 pairs checked against the counter model",
           ptp_node,
           ptp_stamps_checked,
           ptp_pairs_checked
           ));
  chk.check(ptp_lock_pulse >= 0, $sformatf("node %0d: PTP loop locked", ptp_node));
  chk.check(ptp_pulses_used >= PTP_MIN_PULSES, $sformatf(
            "node %0d: %0d PTP pulses after the lock, at least %0d",
            ptp_node,
            ptp_pulses_used,
            PTP_MIN_PULSES
            ));
  chk.check(rms < PTP_RMS_NS, $sformatf(
            "node %0d: PTP stamp error %.4f ns RMS under %.1f ns", ptp_node, rms, PTP_RMS_NS));
  chk.check(ptp_peak < PTP_PEAK_NS, $sformatf(
            "node %0d: PTP stamp error peak %.4f ns under %.1f ns", ptp_node, ptp_peak, PTP_PEAK_NS
            ));
  chk.check(ptp_edge_count >= PTP_EDGE_SAMPLES * PTP_MIN_PULSES, $sformatf(
            "node %0d: %0d PTP edge samples after the lock, at least %0d",
            ptp_node,
            ptp_edge_count,
            PTP_EDGE_SAMPLES * PTP_MIN_PULSES
            ));
  chk.check(edge_rms < PTP_RMS_NS, $sformatf(
            "node %0d: PTP edge error %.4f ns RMS under %.1f ns", ptp_node, edge_rms, PTP_RMS_NS));
  chk.check(
      ptp_edge_peak < PTP_PEAK_NS, $sformatf(
      "node %0d: PTP edge error peak %.4f ns under %.1f ns", ptp_node, ptp_edge_peak, PTP_PEAK_NS));
  chk.check(
      ptp_pairs_checked >= min_pairs, $sformatf(
      "node %0d: %0d SYNC0 pairs checked, at least %0d", ptp_node, ptp_pairs_checked, min_pairs));
endtask
