// Drift servo unit testbench

module tb_servo;
  import odc_pkg::*;
  import odc_model_pkg::*;

  localparam int MAX_CYCLES = 400_000;
  localparam int COMMIT_DELAY = 5;
  localparam int CHECK_DELAY = 7;
  localparam int BUSY_CLOCKS = 4;
  localparam longint CLAMP_LIMIT = TRIM_CLAMP_MAX;

  // A command in flight, from its valid clock until its check clock
  typedef struct {
    longint unsigned valid_clock;
    bit              move;
    bit              discarded;
    odc_servo_loop_t result;
  } flight_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  servo_cmd_t               cmd;
  servo_stat_t              stat;
  logic signed [TRIM_W-1:0] trim;

  odc_servo u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_servo_cmd (cmd),
      .o_servo_stat(stat),
      .o_trim      (trim)
  );

  always #1 clk = ~clk;

  // Reference state
  longint unsigned clock_number = 0;
  odc_servo_loop_t committed;
  flight_t         flights            [$];
  bit              checking = 1'b0;

  // Results
  int unsigned     checks = 0;
  int unsigned     errors = 0;
  int unsigned     updates_sent = 0;
  int unsigned     moves_sent = 0;
  int unsigned     flushes_sent = 0;
  int unsigned     discarded_seen = 0;
  int unsigned     clamp_hits = 0;
  int unsigned     slew_hits = 0;
  int unsigned     saturations = 0;
  string           phase = "";

  // Last command and its valid clock, whose fields must hold for a while
  servo_cmd_t      held;
  longint unsigned held_clock = 0;
  bit              held_on = 1'b0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("[clock %0d] %s: %s", clock_number, phase, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // Expected outputs of this clock, then the inputs of this clock
  always @(posedge clk) begin
    servo_cmd_t        now_cmd;
    logic       [22:0] check_trim;
    bit                check_expected;
    bit                busy_expected;
    clock_number <= clock_number + 1;
    if (clock_number > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d clocks", MAX_CYCLES);
    now_cmd = cmd;

    if (!rst_n) begin
      committed = '{default: 0};
      flights.delete();
    end else begin
      // Commits made at the end of earlier clocks
      foreach (flights[k]) begin
        if (flights[k].valid_clock + COMMIT_DELAY + 1 == clock_number && !flights[k].discarded)
          committed = flights[k].result;
      end

      // Flush of this clock discards earlier commands that have not committed
      if (now_cmd.flush) begin
        foreach (flights[k]) begin
          if (flights[k].valid_clock < clock_number &&
              flights[k].valid_clock + COMMIT_DELAY >= clock_number && !flights[k].discarded) begin
            flights[k].discarded = 1'b1;
            discarded_seen++;
          end
        end
      end

      // New command, computed from the trim in force and the stored I and W
      if (now_cmd.valid) begin
        flight_t item;
        odc_servo_loop_t prior;
        prior = committed;
        item.valid_clock = clock_number;
        item.move = now_cmd.move;
        item.discarded = 1'b0;
        if (now_cmd.move)
          item.result = odc_servo_model::move(
            longint'(now_cmd.operand.host_trim),
            longint'(now_cmd.slew),
            longint'(now_cmd.clamp),
            prior
          );
        else
          item.result = odc_servo_model::update(
            longint'(now_cmd.tdiff),
            now_cmd.operand.gains.gain_p,
            now_cmd.operand.gains.gain_i,
            longint'(now_cmd.slew),
            longint'(now_cmd.clamp),
            prior,
            now_cmd.preset
          );
        if (item.result.trim == prior.trim + longint'(now_cmd.slew) ||
            item.result.trim == prior.trim - longint'(now_cmd.slew))
          slew_hits++;
        if (item.result.trim == longint'(now_cmd.clamp) ||
            item.result.trim == -longint'(now_cmd.clamp))
          clamp_hits++;
        flights.push_back(item);
      end

      // Busy, check and trim of this clock
      busy_expected = 1'b0;
      check_expected = 1'b0;
      check_trim = '0;
      foreach (flights[k]) begin
        if (!flights[k].move && !flights[k].discarded &&
            flights[k].valid_clock + BUSY_CLOCKS >= clock_number)
          busy_expected = 1'b1;
        if (!flights[k].move && !flights[k].discarded &&
            flights[k].valid_clock + CHECK_DELAY == clock_number) begin
          check_expected = 1'b1;
          check_trim = 23'(flights[k].result.trim);
        end
      end
      while (flights.size() != 0 && flights[0].valid_clock + CHECK_DELAY <= clock_number)
      void'(flights.pop_front());

      if (checking) begin
        check(trim === TRIM_W'(committed.trim), $sformatf(
              "o_trim %0d, expected %0d", trim, committed.trim));
        check(stat.busy === busy_expected, $sformatf(
              "busy %b, expected %b", stat.busy, busy_expected));
        check(stat.check === check_expected, $sformatf(
              "check %b, expected %b", stat.check, check_expected));
        check(stat.trim === 23'(committed.trim), $sformatf(
              "status trim %0d, expected %0d", stat.trim, committed.trim));
        if (check_expected)
          check(stat.trim === check_trim, $sformatf(
                "trim at the check %0d, expected %0d", stat.trim, check_trim));
      end
    end
  end

  // Stimulus

  // Random values for the fields while no command needs them
  function automatic servo_cmd_t noise();
    servo_cmd_t value;
    value = servo_cmd_t'($bits(servo_cmd_t)'({$urandom, $urandom, $urandom, $urandom}));
    value.valid = 1'b0;
    value.flush = 1'b0;
    return value;
  endfunction

  // Drive the inputs of the next clock
  task automatic drive(servo_cmd_t value);
    @(negedge clk);
    cmd = value;
  endtask

  // Fields of the clocks after a valid: move holds until the trim is
  // presented, the difference one clock longer than valid, and everything
  // else is noise
  function automatic servo_cmd_t hold_fields(longint unsigned next_clock);
    servo_cmd_t value;
    value = noise();
    if (!held_on || next_clock > held_clock + COMMIT_DELAY + 1) return value;
    value.move = held.move;
    if (!held.move && next_clock == held_clock + 1) value.tdiff = held.tdiff;
    return value;
  endfunction

  // Idle clocks with the fields that must hold
  task automatic idle(int unsigned count);
    repeat (count) drive(hold_fields(clock_number + 1));
  endtask

  // Send one command, then hold its fields until its trim is presented
  task automatic send(servo_cmd_t value);
    value.valid = 1'b1;
    if (value.flush) flushes_sent++;
    if (value.move) moves_sent++;
    else updates_sent++;
    drive(value);
    held = value;
    held_clock = clock_number;
    held_on = 1'b1;
  endtask

  // Flush without a new command, with the fields of the last one
  task automatic flush_alone();
    servo_cmd_t value;
    value = hold_fields(clock_number + 1);
    value.flush = 1'b1;
    flushes_sent++;
    drive(value);
    held_on = 1'b0;
  endtask

  function automatic servo_cmd_t update_cmd(int signed e, int p, int i, int unsigned slew,
                                            int unsigned clamp, bit preset = 1'b0,
                                            bit flush = 1'b0);
    servo_cmd_t value;
    value = noise();
    value.move = 1'b0;
    value.preset = preset;
    value.flush = flush;
    value.tdiff = e;
    value.operand.gains.gain_p = 5'(p);
    value.operand.gains.gain_i = 5'(i);
    value.slew = 23'(slew);
    value.clamp = 22'(clamp);
    return value;
  endfunction

  function automatic servo_cmd_t move_cmd(int signed host, int unsigned slew, int unsigned clamp,
                                          bit flush = 1'b0);
    servo_cmd_t value;
    value = noise();
    value.move = 1'b1;
    value.preset = 1'b0;
    value.flush = flush;
    value.operand.host_trim = 23'(host);
    value.slew = 23'(slew);
    value.clamp = 22'(clamp);
    return value;
  endfunction

  // Update with the spacing the monitor keeps
  task automatic update_spaced(int signed e, int p, int i, int unsigned slew, int unsigned clamp,
                               bit preset = 1'b0);
    send(update_cmd(e, p, i, slew, clamp, preset));
    idle(COMMIT_DELAY + 1 + $urandom_range(3));
  endtask

  task automatic start(string name);
    phase = name;
    $display("[clock %0d] %s", clock_number, name);
    @(negedge clk);
    rst_n = 1'b0;
    cmd   = noise();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    held_on = 1'b0;
  endtask

  // Trim of the reference, once every command in flight has committed
  task automatic settle_and_read(output longint value);
    idle(CHECK_DELAY + 2);
    value = committed.trim;
  endtask

  // DR-2: from rest a node ahead slows down and a node behind speeds up
  task automatic test_sign();
    longint value;
    int signed e_list[$] = '{1, 256, 25_600, 2_147_483_647, -1, -256, -25_600, -2_147_483_648};
    foreach (e_list[k]) begin
      start($sformatf("sign from rest, e = %0d", e_list[k]));
      update_spaced(e_list[k], 9, 4, 161_000, CLAMP_LIMIT);
      settle_and_read(value);
      if (e_list[k] > 0)
        check(value < 0, $sformatf("e %0d moved the trim to %0d", e_list[k], value));
      else check(value > 0, $sformatf("e %0d moved the trim to %0d", e_list[k], value));
      check(value == longint'(trim), "trim settled");
    end
  endtask

  // DR-7: both ends of the gain range, the largest differences and saturation
  task automatic test_gains();
    int p_list[$] = '{-16, -15, -1, 0, 1, 8, 14, 15};
    int signed e_list[$] = '{2_147_483_647, -2_147_483_648, 1_000_000, -3, 7, -1};
    start("gain ends");
    foreach (p_list[a]) begin
      foreach (e_list[b]) begin
        update_spaced(e_list[b], p_list[a], p_list[(a+b)%p_list.size()], 8_388_607, CLAMP_LIMIT,
                      1'b1);
        update_spaced(-e_list[b] / 2, p_list[(a+3)%p_list.size()], p_list[a], 8_388_607,
                      CLAMP_LIMIT);
      end
    end
    start("saturation to 23 bits");
    update_spaced(2_147_483_647, 15, 15, 8_388_607, CLAMP_LIMIT);
    update_spaced(2_147_483_647, 15, 15, 8_388_607, CLAMP_LIMIT);
    update_spaced(-2_147_483_648, 15, 15, 8_388_607, CLAMP_LIMIT);
    update_spaced(-2_147_483_648, -16, -16, 8_388_607, CLAMP_LIMIT);
    update_spaced(-1, -16, -16, 8_388_607, CLAMP_LIMIT);
    update_spaced(1, -16, -16, 8_388_607, CLAMP_LIMIT);
  endtask

  // Clamp, slew limit, a lowered clamp and a zero slew
  task automatic test_limits();
    longint value;
    start("slew limit");
    for (int k = 0; k < 12; k++)
      update_spaced(-2_000_000 + k * 300_000, 9, 4, 161_000, CLAMP_LIMIT);
    start("clamp and windup");
    for (int k = 0; k < 10; k++) update_spaced(2_000_000, 12, 6, 4_000_000, 1_000_000);
    for (int k = 0; k < 10; k++) update_spaced(-200, 12, 6, 4_000_000, 1_000_000);
    for (int k = 0; k < 10; k++) update_spaced(-2_000_000, 12, 6, 4_000_000, 1_000_000);
    start("lowered clamp");
    for (int k = 0; k < 6; k++) update_spaced(-2_000_000, 12, 6, 4_000_000, CLAMP_LIMIT);
    for (int k = 0; k < 40; k++) update_spaced(-2_000_000, 12, 6, 100_000, 500_000);
    settle_and_read(value);
    check(value == 500_000, $sformatf("trim back inside the lowered clamp: %0d", value));
    start("zero slew");
    for (int k = 0; k < 6; k++) update_spaced(1_000_000, 9, 4, 0, CLAMP_LIMIT);
    settle_and_read(value);
    check(value == 0, $sformatf("trim with zero slew: %0d", value));
    start("zero clamp");
    for (int k = 0; k < 6; k++) update_spaced(1_000_000, 9, 4, 161_000, 0);
    settle_and_read(value);
    check(value == 0, $sformatf("trim with zero clamp: %0d", value));
  endtask

  // Free-run moves, the preset and flushes
  task automatic test_moves_flush();
    longint value;
    start("moves");
    for (int k = 0; k < 8; k++) begin
      send(move_cmd(2_000_000, 161_000, CLAMP_LIMIT));
      idle(COMMIT_DELAY + 1 + $urandom_range(4));
    end
    send(move_cmd(-4_194_304, 3_000_000, CLAMP_LIMIT));
    idle(COMMIT_DELAY + 1);
    send(move_cmd(4_194_303, 8_388_607, 2_000_000));
    settle_and_read(value);
    check(value == 2_000_000, $sformatf("move to a host trim beyond the clamp: %0d", value));
    start("preset after moves");
    send(move_cmd(-1_000_000, 2_000_000, CLAMP_LIMIT));
    idle(COMMIT_DELAY + 1);
    update_spaced(100, 9, 4, 161_000, CLAMP_LIMIT, 1'b1);
    update_spaced(100, 9, 4, 161_000, CLAMP_LIMIT);
    start("flush with a new command");
    for (int gap = 1; gap <= COMMIT_DELAY + 1; gap++) begin
      send(update_cmd(30_000, 9, 4, 161_000, CLAMP_LIMIT));
      idle(gap - 1);
      send(update_cmd(-30_000, 9, 4, 161_000, CLAMP_LIMIT, 1'b0, 1'b1));
      idle(COMMIT_DELAY + 3);
      send(move_cmd(400_000, 161_000, CLAMP_LIMIT));
      idle(gap - 1);
      send(update_cmd(5_000, 9, 4, 161_000, CLAMP_LIMIT, 1'b1, 1'b1));
      idle(COMMIT_DELAY + 3);
    end
    start("flush alone");
    for (int gap = 0; gap <= COMMIT_DELAY + 1; gap++) begin
      send(update_cmd(-60_000, 9, 4, 161_000, CLAMP_LIMIT));
      idle(gap);
      flush_alone();
      idle(CHECK_DELAY + 2);
    end
  endtask

  // Random commands, spacings, flushes and resets
  task automatic test_random(int unsigned count);
    start("random");
    for (int unsigned n = 0; n < count; n++) begin
      servo_cmd_t  value;
      int unsigned kind;
      int signed   e;
      kind = $urandom_range(99);
      case ($urandom_range(
          5
      ))
        0: e = $urandom;
        1: e = int'($urandom_range(2000)) - 1000;
        2: e = (($urandom_range(1) == 0) ? 2_147_483_647 : -2_147_483_648);
        default: e = int'($urandom_range(200_000)) - 100_000;
      endcase
      if (kind < 15)
        value = move_cmd(
            int'($urandom_range(
                8_388_607
            )) - 4_194_304,
            $urandom_range(
                300_000
            ),
            $urandom_range(
                CLAMP_LIMIT)
        );
      else
        value = update_cmd(
            e,
            int'($urandom_range(
                31
            )) - 16,
            int'($urandom_range(
                31
            )) - 16,
            ($urandom_range(
                3
            ) == 0) ? $urandom_range(
                8_388_607
            ) : $urandom_range(
                200_000
            ),
            ($urandom_range(
                3
            ) == 0) ? $urandom_range(
                CLAMP_LIMIT
            ) : CLAMP_LIMIT,
            $urandom_range(
                7) == 0
        );
      value.flush = (kind >= 90);
      send(value);

      // The monitor's spacing, or a flush that may come sooner
      if ($urandom_range(9) == 0 && n + 1 < count) begin
        idle($urandom_range(COMMIT_DELAY));
        value = update_cmd(
            int'($urandom_range(
                200_000
            )) - 100_000,
            int'($urandom_range(
                31
            )) - 16,
            int'($urandom_range(
                31
            )) - 16,
            $urandom_range(
                200_000
            ),
            CLAMP_LIMIT,
            $urandom_range(
                1
            ),
            1'b1
        );
        send(value);
      end else if ($urandom_range(15) == 0) begin
        idle($urandom_range(COMMIT_DELAY));
        flush_alone();
      end
      idle(COMMIT_DELAY + $urandom_range(4));

      // Reset in mid-run
      if ($urandom_range(199) == 0) begin
        int unsigned wait_clocks;
        wait_clocks = $urandom_range(COMMIT_DELAY);
        send(update_cmd(e, 9, 4, 161_000, CLAMP_LIMIT));
        idle(wait_clocks);
        start("random after a reset");
      end
    end
  endtask

  initial begin
    cmd = '0;
    repeat (4) @(negedge clk);
    test_sign();
    test_gains();
    test_limits();
    test_moves_flush();
    test_random(4000);
    idle(CHECK_DELAY + 4);
    checking = 1'b0;

    $display("%0d updates, %0d moves, %0d flushes sent, %0d commands discarded", updates_sent,
             moves_sent, flushes_sent, discarded_seen);
    $display("%0d slew-limited and %0d clamped results", slew_hits, clamp_hits);
    if (discarded_seen == 0 || slew_hits == 0 || clamp_hits == 0) fail("a case was not reached");
    if (checks == 0) fail("no check ran");
    $display("tb_servo: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
