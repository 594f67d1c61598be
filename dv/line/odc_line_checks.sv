// Otley-DC line invariants

module odc_line_checks
  import odc_pkg::*;
#(
    parameter bit FINE_EN = 1'b1,
    parameter int NODE = 0,
    parameter int LIMIT_WINDOW = SERVO_LATENCY + 2
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input systime_t                 i_time,
    input logic                     i_step,
    input logic signed [TRIM_W-1:0] i_trim,
    input reg_req_t                 i_reg_req,
    input servo_cmd_t               i_servo_cmd,
    input logic                     i_sync_active,
    input logic        [      63:0] i_sync_start,
    input logic        [      31:0] i_sync_cycle,
    input logic                     i_sync0,
    input logic        [       3:0] i_sync0_fine,
    input logic                     i_dg_valid,
    input logic                     i_dg_read,
    input logic                     i_dg_rvalid,
    input logic        [       7:0] i_dg_rdata
);

  localparam int TIME_W = NS_W + FRAC_W;
  localparam int SLEW_W = SERVO_W;
  localparam logic [TIME_W-1:0] NOMINAL_INCREMENT = {64'd1, NOMINAL_FRAC};

  // Fine step and its tolerances, in 2^-32 ns
  localparam longint FINE_STEP_FRAC = longint'(FINE_STEP_TS) << (FRAC_W - TS_FRAC_W);
  localparam longint TRIM_SLACK = 2 * longint'(TRIM_CLAMP_MAX);
  localparam longint TICK_MAX = (longint'(1) << FRAC_W) + longint'(NOMINAL_FRAC) + TRIM_SLACK;
  localparam longint MISSING_AFTER = 4 * TICK_MAX;
  localparam logic signed [TIME_W-1:0] PIN_TOLERANCE = TIME_W'(FINE_STEP_FRAC + TRIM_SLACK);

  // A step that leaves less than this before the pending target may stop SYNC0 as late
  localparam longint LATE_MARGIN_NS = longint'(SYNC_GUARD_NS) + 4 * longint'(SEQ_BUDGET);

  typedef enum int {
    INV_TIME,
    INV_SLEW,
    INV_SYNC,
    INV_BYTE
  } invariant_e;
  localparam int NUM_INV = 4;

  int unsigned                     passed           [NUM_INV];
  int unsigned                     failed           [NUM_INV];
  int unsigned                     steps_seen;
  int unsigned                     sync_exempt;
  int unsigned                     quiet_after = 20;

  // Previous-clock samples
  logic                            rst_n_prev;
  logic                            rst_n_prev2;
  systime_t                        time_prev;
  logic signed [             31:0] trim_prev;
  logic signed [             31:0] trim_prev2;
  logic                            sync0_prev;
  logic                            sync_active_prev;

  // Slew registers as written by the host, and the slews of recent commands
  logic        [       SLEW_W-1:0] slew_acq;
  logic        [       SLEW_W-1:0] slew_track;
  logic        [       SLEW_W-1:0] slew_acq_prev;
  logic        [       SLEW_W-1:0] slew_track_prev;
  int                              command_age      [      2];
  logic        [       SLEW_W-1:0] command_slew     [      2];

  // SYNC0 target tracking
  logic                            sync_checking;
  logic        [             63:0] sync_target;
  logic        [             31:0] sync_cycle;

  // Read strobes in flight
  logic        [DG_RD_LATENCY-1:0] read_pipe;

  initial begin
    for (int i = 0; i < NUM_INV; i++) begin
      passed[i] = 0;
      failed[i] = 0;
    end
    steps_seen  = 0;
    sync_exempt = 0;
  end

  function automatic string inv_name(int index);
    case (index)
      INV_TIME: return "time advance";
      INV_SLEW: return "trim slew";
      INV_SYNC: return "SYNC0 pulse";
      default:  return "byte deadline";
    endcase
  endfunction

  // Count a failure; callers count passes themselves so that no message is formatted for them
  function automatic void fail(int index, string what);
    failed[index]++;
    if (failed[index] <= quiet_after) $error("node %0d %s: FAIL %s", NODE, inv_name(index), what);
  endfunction

  // Add the counts to the caller's totals; an invariant that was never checked fails
  function automatic void close(inout int unsigned total_passed, inout int unsigned total_failed);
    for (int i = 0; i < NUM_INV; i++) begin
      if (passed[i] == 0 && failed[i] == 0) begin
        failed[i] = 1;
        $error("node %0d %s: no check was made", NODE, inv_name(i));
      end
      $display("node %0d %s: %0d checks, %0d failed", NODE, inv_name(i), passed[i] + failed[i],
               failed[i]);
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display(
        "node %0d line checks: %0d landed steps exempted, %0d SYNC0 activations left unchecked",
        NODE, steps_seen, sync_exempt);
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic bit programmed_slew(logic [SLEW_W-1:0] slew, bit move);
    bit acquire;
    acquire = slew == slew_acq || slew == slew_acq_prev;
    return move ? acquire : acquire || slew == slew_track || slew == slew_track_prev;
  endfunction

  // Write one 32-bit register of the group from the register path
  function automatic logic [31:0] merge_word(logic [31:0] old_value, int word);
    logic [31:0] merged;
    merged = old_value;
    for (int b = 0; b < 4; b++) begin
      if (i_reg_req.wstrb[4*word+b]) merged[8*b+:8] = i_reg_req.wdata[32*word+8*b+:8];
    end
    return merged;
  endfunction

  // Invariant 1: time advance
  always @(posedge i_clk) begin
    logic [TIME_W-1:0] expected;
    logic signed [31:0] applied;
    if (i_rst_n) begin
      if (magnitude(longint'(i_trim)) <= longint'(TRIM_CLAMP_MAX)) passed[INV_TIME]++;
      else fail(INV_TIME, $sformatf("trim %0d outside the clamp", i_trim));
    end
    if (i_rst_n && rst_n_prev) begin
      if (i_step) begin
        steps_seen++;
      end else begin
        applied  = rst_n_prev2 ? trim_prev2 : '0;
        expected = time_prev + NOMINAL_INCREMENT + TIME_W'(signed'(applied));
        if (i_time === expected) passed[INV_TIME]++;
        else
          fail(INV_TIME, $sformatf(
               "time 0x%0h.%08h after 0x%0h.%08h with trim %0d, expected 0x%0h.%08h",
               i_time.ns,
               i_time.frac,
               time_prev.ns,
               time_prev.frac,
               applied,
               expected[TIME_W-1:FRAC_W],
               expected[FRAC_W-1:0]
               ));
      end
    end
  end

  // Invariant 2: trim slew within the limit in force
  always @(posedge i_clk) begin
    logic [SLEW_W-1:0] limit;
    longint change;
    if (!i_rst_n) begin
      slew_acq     <= SLEW_W'(161_000);
      slew_track   <= SLEW_W'(8_000);
      command_age  <= '{default: LIMIT_WINDOW};
      command_slew <= '{default: '0};
    end else begin
      if (i_reg_req.wr && !i_reg_req.dg && {i_reg_req.addr[11:3], 3'b000} == REG_SLEW_ACQ) begin
        slew_acq   <= SLEW_W'(merge_word(32'(slew_acq), 0));
        slew_track <= SLEW_W'(merge_word(32'(slew_track), 1));
      end

      // Check that every command carries a programmed slew, the acquire slew for a move
      if (i_servo_cmd.valid) begin
        if (programmed_slew(i_servo_cmd.slew, i_servo_cmd.move)) passed[INV_SLEW]++;
        else
          fail(INV_SLEW, $sformatf(
               "command slew %0d (move %b), programmed acquire %0d track %0d",
               i_servo_cmd.slew,
               i_servo_cmd.move,
               slew_acq,
               slew_track
               ));
      end

      // Keep the two latest commands; they come at least SERVO_SPACING clocks apart
      if (i_servo_cmd.valid) begin
        command_age  <= '{1, command_age[0] + 1};
        command_slew <= '{i_servo_cmd.slew, command_slew[0]};
      end else begin
        for (int i = 0; i < 2; i++) begin
          if (command_age[i] < LIMIT_WINDOW) command_age[i] <= command_age[i] + 1;
        end
      end

      // Allow a change only within the slew of a command still in flight
      change = longint'(i_trim) - longint'(trim_prev);
      if (rst_n_prev && change != 0) begin
        limit = '0;
        for (int i = 0; i < 2; i++) begin
          if (command_age[i] < LIMIT_WINDOW && command_slew[i] > limit) limit = command_slew[i];
        end
        if (magnitude(change) <= longint'(limit)) passed[INV_SLEW]++;
        else
          fail(INV_SLEW, $sformatf(
               "trim %0d -> %0d moves %0d, largest slew of the commands of the last %0d clocks %0d",
               trim_prev,
               i_trim,
               change,
               LIMIT_WINDOW,
               limit
               ));
      end
    end
    slew_acq_prev   <= slew_acq;
    slew_track_prev <= slew_track;
  end

  // Invariant 3: one SYNC0 pulse per cycle, within one fine step of its target
  always @(posedge i_clk) begin
    logic signed [TIME_W-1:0] deviation;
    logic [TIME_W-1:0] pin_time;
    logic ok;
    if (!i_rst_n || !i_sync_active) begin
      sync_checking <= 1'b0;
    end else if (!sync_active_prev) begin
      sync_checking <= 1'b1;
      sync_target   <= i_sync_start;
      sync_cycle    <= i_sync_cycle;
    end else if (sync_checking) begin
      if (i_step) begin

        // Keep the target across a step unless it may now be late
        if ($signed(sync_target - i_time.ns) < LATE_MARGIN_NS) begin
          sync_checking <= 1'b0;
          sync_exempt++;
        end
      end else if (i_sync0 && !sync0_prev && rst_n_prev) begin

        // Place the pin at the edge before this clock plus the fine delay
        pin_time  = time_prev + (FINE_EN ? TIME_W'(i_sync0_fine) * TIME_W'(FINE_STEP_FRAC) : '0);
        deviation = pin_time - {sync_target, 32'h0};
        if (FINE_EN) ok = deviation <= PIN_TOLERANCE && deviation >= -PIN_TOLERANCE;
        else ok = deviation >= 0 && deviation < TIME_W'(TICK_MAX);
        if (ok) passed[INV_SYNC]++;
        else
          fail(INV_SYNC, $sformatf(
               "rise at 0x%0h.%08h (code %0d) is %0d x 2^-32 ns from target %0d",
               time_prev.ns,
               time_prev.frac,
               i_sync0_fine,
               deviation,
               sync_target
               ));
        sync_target <= sync_target + 64'(sync_cycle);
      end else if ($signed(
              {i_time.ns, i_time.frac} - {sync_target, 32'h0}
          ) > TIME_W'(MISSING_AFTER)) begin
        fail(INV_SYNC, $sformatf(
             "no rise for target %0d by time 0x%0h.%08h", sync_target, i_time.ns, i_time.frac));
        sync_target <= sync_target + 64'(sync_cycle);
      end
    end
  end

  // Invariant 4: every read byte exactly DG_RD_LATENCY clocks after its strobe
  always @(posedge i_clk) begin
    logic ok;
    if (!i_rst_n) begin
      read_pipe <= '0;
      if (rst_n_prev === 1'b0) begin
        if (i_dg_rvalid === 1'b0) passed[INV_BYTE]++;
        else fail(INV_BYTE, "o_dg_rvalid high in reset");
      end
    end else begin
      read_pipe <= {read_pipe[DG_RD_LATENCY-2:0], i_dg_valid && i_dg_read};
      if (read_pipe[DG_RD_LATENCY-1] || i_dg_rvalid !== 1'b0) begin
        ok = i_dg_rvalid === read_pipe[DG_RD_LATENCY-1];
        if (read_pipe[DG_RD_LATENCY-1] && $isunknown(i_dg_rdata)) ok = 1'b0;
        if (ok) passed[INV_BYTE]++;
        else
          fail(INV_BYTE, $sformatf(
               "o_dg_rvalid %b data 0x%h, read strobe %0d clocks before: %b",
               i_dg_rvalid,
               i_dg_rdata,
               DG_RD_LATENCY,
               read_pipe[DG_RD_LATENCY-1]
               ));
      end
    end
  end

  // Previous-clock samples
  always @(posedge i_clk) begin
    rst_n_prev       <= i_rst_n;
    rst_n_prev2      <= rst_n_prev;
    time_prev        <= i_time;
    trim_prev        <= i_rst_n ? i_trim : '0;
    trim_prev2       <= trim_prev;
    sync0_prev       <= i_sync0;
    sync_active_prev <= i_sync_active && i_rst_n;
  end

  // Assertions
  a_trim_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_trim <= TRIM_CLAMP_MAX) && (i_trim >= -TRIM_CLAMP_MAX));

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_dg_valid && i_dg_read) |-> ##DG_RD_LATENCY i_dg_rvalid);

  a_time_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_prev || !rst_n_prev2)
      !i_step |-> {i_time.ns, i_time.frac} == {time_prev.ns, time_prev.frac} + NOMINAL_INCREMENT
      + TIME_W'(signed'(trim_prev2)));

endmodule
