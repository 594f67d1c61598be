// Monitor and servo unit testbench

module tb_monitor;
  import odc_pkg::*;

  localparam int MAX_CYCLES = 20_000;
  localparam int QUIET_CLOCKS = 40;
    localparam logic [31:0] DROPPED_BIT = 32'h80;
  localparam int E_SMALL = 100;

  // Trims of the starting gains (p 9, i 4) from rest for E_SMALL twice
  localparam int TRIM_FIRST = -(E_SMALL * 512 + E_SMALL * 16);
  localparam int TRIM_SECOND = -(E_SMALL * 512 + 2 * E_SMALL * 16);

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  reg_req_t                 reg_req;
  reg_rsp_t                 reg_rsp;
  ctrl_t                    ctrl;
  logic                     step;
  logic                     tdiff_valid;
  logic        [      31:0] tdiff;
  servo_cmd_t               servo_cmd;
  servo_stat_t              servo_stat;
  logic signed [TRIM_W-1:0] trim;
  logic                     irq_lock;
  logic                     irq_phase_alarm;
  logic                     irq_freq_alarm;
  logic                     irq_ref_lost;

  odc_monitor #(
      .HOLDOVER_EN(1'b1)
  ) u_monitor (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_reg_req        (reg_req),
      .o_reg_rsp        (reg_rsp),
      .i_ctrl           (ctrl),
      .i_step           (step),
      .i_tdiff_valid    (tdiff_valid),
      .i_tdiff          (tdiff),
      .o_servo_cmd      (servo_cmd),
      .i_servo_stat     (servo_stat),
      .o_irq_lock       (irq_lock),
      .o_irq_phase_alarm(irq_phase_alarm),
      .o_irq_freq_alarm (irq_freq_alarm),
      .o_irq_ref_lost   (irq_ref_lost)
  );

  odc_servo u_servo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_servo_cmd (servo_cmd),
      .o_servo_stat(servo_stat),
      .o_trim      (trim)
  );

  always #1 clk = ~clk;

  int unsigned     checks = 0;
  int unsigned     errors = 0;
  longint unsigned clock_number = 0;
  string           phase = "";

  always @(posedge clk) begin
    clock_number <= clock_number + 1;
    if (clock_number > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d clocks", MAX_CYCLES);
  end

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 30) $error("[clock %0d] %s: %s", clock_number, phase, what);
    end
  endfunction

  // Drive the inputs of the next clock, with no register access
  task automatic next_clock();
    @(negedge clk);
    reg_req = '0;
    step = 1'b0;
    tdiff_valid = 1'b0;
  endtask

  // Read SERVO_STATUS and the trim as they are at the end of the current clock
  task automatic read_status(output logic [31:0] value, output logic signed [TRIM_W-1:0] trim_seen);
    reg_req.rd   = 1'b1;
    reg_req.addr = REG_SERVO_STATUS[11:2];
    @(posedge clk);
    value = reg_rsp.rdata[31:0];
    trim_seen = trim;
  endtask

  // Clear every sticky bit of SERVO_STATUS in the next clock
  task automatic clear_sticky();
    next_clock();
    reg_req.wr    = 1'b1;
    reg_req.addr  = REG_SERVO_STATUS[11:2];
    reg_req.wdata = 64'hF0;
    reg_req.wstrb = 8'h01;
  endtask

  // Expect a state and the given sticky bits in each of the next clocks
  task automatic expect_quiet(int unsigned count, logic [1:0] state, logic [31:0] sticky,
                              int signed trim_value);
    logic        [      31:0] value;
    logic signed [TRIM_W-1:0] trim_seen;
    repeat (count) begin
      next_clock();
      read_status(value, trim_seen);
      check(value === ({30'b0, state} | sticky), $sformatf(
            "SERVO_STATUS 0x%02h, expected 0x%02h", value, {30'b0, state} | sticky));
      check(trim_seen === TRIM_W'(trim_value), $sformatf(
            "trim %0d, expected %0d", trim_seen, trim_value));
    end
  endtask

  // Present a difference, held for the clocks the datagram engine holds it
  task automatic present(int signed value, bit with_step = 1'b0);
    next_clock();
    tdiff_valid = 1'b1;
    tdiff = value;
    step = with_step;
  endtask

  task automatic start(string name);
    phase = name;
    $display("[clock %0d] %s", clock_number, name);
  endtask

  // Reset with the servo enabled and a difference offered in its last clock
  task automatic reset_enabled(int unsigned clocks);
    repeat (clocks) begin
      next_clock();
      rst_n = 1'b0;
      ctrl = '{reference: 1'b0, servo_en: 1'b1};
    end
    tdiff_valid = 1'b1;
    tdiff = E_SMALL;
    next_clock();
    rst_n = 1'b1;
  endtask

  // The first clock after reset decides on nothing that reset ignored
  task automatic test_reset_enabled();
    start("reset with the servo enabled");
    reset_enabled(4);
    expect_quiet(QUIET_CLOCKS, 2'd0, '0, 0);
  endtask

  // A difference in the first clock after reset is an ordinary one
  task automatic test_first_clock();
    start("difference in the first clock after reset");
    reset_enabled(3);
    tdiff_valid = 1'b1;
    tdiff = E_SMALL;
    expect_quiet(1, 2'd0, '0, 0);
    expect_quiet(6, 2'd1, '0, 0);
    expect_quiet(QUIET_CLOCKS, 2'd1, '0, TRIM_FIRST);
  endtask

  // A second difference while the update runs is dropped
  task automatic test_spacing_drop();
    start("difference within the spacing");
    present(E_SMALL);
    expect_quiet(1, 2'd1, '0, TRIM_FIRST);
    present(E_SMALL);
    expect_quiet(1, 2'd1, '0, TRIM_FIRST);
    expect_quiet(4, 2'd1, DROPPED_BIT, TRIM_FIRST);
    expect_quiet(QUIET_CLOCKS, 2'd1, DROPPED_BIT, TRIM_SECOND);
    clear_sticky();
    expect_quiet(2, 2'd1, '0, TRIM_SECOND);
  endtask

  // A difference that comes with a step is dropped, the step stays acquire
  task automatic test_step_with_difference();
    start("difference in the clock of a step");
    present(-E_SMALL, 1'b1);
    expect_quiet(1, 2'd1, '0, TRIM_SECOND);
    expect_quiet(QUIET_CLOCKS, 2'd1, DROPPED_BIT, TRIM_SECOND);
    clear_sticky();
  endtask

  // Reset in the middle of an update
  task automatic test_reset_running();
    start("reset while an update runs");
    present(E_SMALL);
    next_clock();
    next_clock();
    reset_enabled(2);
    expect_quiet(QUIET_CLOCKS, 2'd0, '0, 0);
  endtask

  initial begin
    reg_req = '0;
    ctrl = '0;
    step = 1'b0;
    tdiff_valid = 1'b0;
    tdiff = '0;
    test_reset_enabled();
    test_first_clock();
    test_spacing_drop();
    test_step_with_difference();
    test_reset_running();
    test_reset_enabled();
    next_clock();
    if (checks == 0) check(1'b0, "no check ran");
    $display("tb_monitor: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
