// Time base unit testbench

module tb_timebase;
  import odc_pkg::*;

  localparam int TIME_W = NS_W + FRAC_W;
  localparam int MAX_CYCLES = 400_000;
  localparam int RANDOM_CYCLES = 60_000;
  localparam logic [63:0] TWO_POW_32 = 64'h1_0000_0000;

  // Request as the reference sees it
  typedef struct packed {
    logic            load;
    logic            step;
    logic            offset;
    logic [NS_W-1:0] host_value;
    logic [NS_W-1:0] offset_value;
  } request_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  reg_req_t                 reg_req;
  reg_rsp_t                 reg_rsp;
  logic signed [TRIM_W-1:0] trim;
  logic        [  NS_W-1:0] offset_reg;
  systime_t                 time_out;
  logic                     step_out;

  // Reference state
  logic        [TIME_W-1:0] ref_time;
  logic                     ref_step;
  logic        [TRIM_W-1:0] ref_trim;
  request_t                 ref_staged;
  request_t                 ref_landing;
  logic                     checking = 1'b0;

  // Results
  int                       cycle_count = 0;
  int                       check_count = 0;
  int                       error_count = 0;
  int                       tests_passed = 0;
  int                       tests_failed = 0;
  int                       test_errors_at_start;
  string                    test_name;
  bit                       random_trim = 1'b0;
  bit                       idle_noise = 1'b1;

  // Landings seen around a wrap of the low word, per kind
  int                       wrap_at_landing         [3];
  int                       wrap_before_landing     [3];
  int                       wrap_after_landing      [3];
  logic                     prev_landing_kind_valid;
  int                       prev_landing_kind;

  odc_timebase u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_reg_req(reg_req),
      .o_reg_rsp(reg_rsp),
      .i_trim   (trim),
      .i_offset (offset_reg),
      .o_time   (time_out),
      .o_step   (step_out)
  );

  always #1 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > MAX_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
    end
  end

  // Zero the unwritten bytes of a write, as the register path does
  function automatic logic [63:0] written_bytes(input logic [63:0] data, input logic [7:0] wstrb);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = wstrb[i] ? data[8*i+:8] : 8'h00;
    end
    return value;
  endfunction

  // Merge the written bytes of a write into a register value
  function automatic logic [63:0] merged(input logic [63:0] old, input reg_req_t req);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = req.wstrb[i] ? req.wdata[8*i+:8] : old[8*i+:8];
    end
    return value;
  endfunction

  function automatic logic is_offset_write(input reg_req_t req);
    return req.wr && ({req.addr[11:3], 3'b0} == REG_OFFSET_LO);
  endfunction

  // Decode a request from the inputs of one clock
  function automatic request_t decode(input reg_req_t req, input logic [63:0] offset_old);
    request_t r;
    r.load = req.wr && (req.wstrb[7:4] != 0) && ({req.addr[11:3], 3'b0} == REG_LOAD_LO);
    r.step = req.wr && (req.wstrb[7:4] != 0) && ({req.addr[11:3], 3'b0} == REG_STEP_LO);
    r.host_value = written_bytes(req.wdata, req.wstrb);
    r.offset = is_offset_write(req);
    r.offset_value = merged(offset_old, req) - offset_old;
    return r;
  endfunction

  function automatic logic lands(input request_t r);
    return r.load || (r.step && (r.host_value != 0)) || (r.offset && (r.offset_value != 0));
  endfunction

  function automatic int kind_of(input request_t r);
    if (r.load) return 0;
    if (r.step && (r.host_value != 0)) return 1;
    return 2;
  endfunction

  // Report one mismatch
  task automatic mismatch(input string what);
    error_count++;
    if (error_count <= 20) begin
      $error("[%0d] %s: %s", cycle_count, test_name, what);
    end
  endtask

  // Compare, then advance the reference by one clock
  always @(posedge clk) begin
    logic     [TIME_W-1:0] next_time;
    logic     [TIME_W-1:0] increment;
    logic     [       1:0] expected_hit;
    logic     [      63:0] expected_rdata;
    logic                  wrap_now;
    logic     [      63:0] step_total;
    logic     [      65:0] low_sum;
    request_t              incoming;

    if (checking) begin
      check_count++;
      if ({time_out.ns, time_out.frac} !== ref_time) begin
        mismatch($sformatf("time %h_%h expected %h", time_out.ns, time_out.frac, ref_time));
      end
      if (step_out !== ref_step) begin
        mismatch($sformatf("step %b expected %b", step_out, ref_step));
      end
      expected_hit   = 2'b00;
      expected_rdata = 64'h0;
      // The unmapped word of the TRIM group still answers with the group
      if (reg_req.addr[11:3] == REG_TRIM[11:3]) begin
        expected_hit   = {1'b0, !reg_req.addr[2]};
        expected_rdata = {32'h0, ref_trim};
      end else if ((reg_req.addr[11:3] == REG_LOAD_LO[11:3])
          || (reg_req.addr[11:3] == REG_STEP_LO[11:3])) begin
        expected_hit = 2'b01;
      end
      if ((reg_rsp.hit !== expected_hit[0]) || (reg_rsp.rdata !== expected_rdata)) begin
        mismatch($sformatf(
                 "register answer %b %h at %h expected %b %h",
                 reg_rsp.hit,
                 reg_rsp.rdata,
                 {
                   reg_req.addr, 2'b00
                 },
                 expected_hit[0],
                 expected_rdata
                 ));
      end
    end

    if (!rst_n) begin
      ref_time    = '0;
      ref_step    = 1'b0;
      ref_trim    = '0;
      ref_staged  = '0;
      ref_landing = '0;
      prev_landing_kind_valid = 1'b0;
    end else begin
      increment = {64'd1, NOMINAL_FRAC + ref_trim};
      wrap_now  = ({1'b0, ref_time[63:0]} + {1'b0, increment[63:0]}) >= 65'h1_0000_0000_0000_0000;

      // Count where the wrap falls around each landing
      if (prev_landing_kind_valid && wrap_now) begin
        wrap_after_landing[prev_landing_kind]++;
      end
      prev_landing_kind_valid = 1'b0;
      if (lands(ref_staged) && wrap_now) begin
        wrap_before_landing[kind_of(ref_staged)]++;
      end

      if (ref_landing.load) begin
        next_time = {ref_landing.host_value, 32'h0};
      end else if (ref_landing.step) begin
        next_time = ref_time + increment + {ref_landing.host_value, 32'h0};
      end else begin
        next_time = ref_time + increment;
      end
      if (ref_landing.offset) begin
        next_time = next_time + {ref_landing.offset_value, 32'h0};
      end
      if (lands(ref_landing)) begin
        step_total = (ref_landing.step ? ref_landing.host_value : 64'h0)
            + (ref_landing.offset ? ref_landing.offset_value : 64'h0);
        low_sum = {2'b00, ref_time[63:0]} + {2'b00, increment[63:0]}
            + {2'b00, step_total[31:0], 32'h0};
        if (!ref_landing.load && low_sum[64]) begin
          wrap_at_landing[kind_of(ref_landing)]++;
        end
        prev_landing_kind_valid = 1'b1;
        prev_landing_kind = kind_of(ref_landing);
      end

      incoming    = decode(reg_req, offset_reg);
      ref_step    = lands(ref_landing);
      ref_landing = ref_staged;
      ref_staged  = incoming;
      ref_trim    = trim;
      ref_time    = next_time;
    end
  end

  // Keep OFFSET as its owner does, written at the end of the path clock
  always @(posedge clk) begin
    if (!rst_n) offset_reg <= '0;
    else if (is_offset_write(reg_req)) offset_reg <= merged(offset_reg, reg_req);
  end

  // Idle inputs: reads and foreign writes, none of which may land
  function automatic reg_req_t idle_req();
    reg_req_t req;
    req = '0;
    if (idle_noise) begin
      req.addr  = 10'($urandom_range(0, 1023));
      req.wdata = {$urandom, $urandom};
      case ($urandom_range(
          0, 7
      ))
        0: req.addr = REG_TRIM[11:2];
        1: req.addr = REG_LOAD_LO[11:2];
        2: req.addr = REG_STEP_HI[11:2];
        3: req.addr = REG_TRIM[11:2] + 10'd1;
        default: ;
      endcase
      req.rd = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 3) == 0) begin
        // Writes elsewhere, or to the low word only
        req.wr = 1'b1;
        if ((req.addr[11:3] == REG_LOAD_LO[11:3]) || (req.addr[11:3] == REG_STEP_LO[11:3])) begin
          req.wstrb = {4'h0, 4'($urandom)};
        end else begin
          req.wstrb = 8'($urandom);
        end
      end
      if (req.addr[11:3] == REG_OFFSET_LO[11:3]) req.wr = 1'b0;
      req.dg = 1'($urandom_range(0, 1));
      if (req.wr) req.wdata = written_bytes(req.wdata, req.wstrb);
    end
    return req;
  endfunction

  // Random trim within the clamp
  function automatic logic signed [TRIM_W-1:0] random_trim_value();
    case ($urandom_range(
        0, 5
    ))
      0: return TRIM_W'(TRIM_CLAMP_MAX);
      1: return -TRIM_W'(TRIM_CLAMP_MAX);
      2: return '0;
      default: return TRIM_W'($signed($urandom_range(0, 2 * TRIM_CLAMP_MAX)) - TRIM_CLAMP_MAX);
    endcase
  endfunction

  // Assign the trim as the tasks do, because Verilator refuses blocking and
  // nonblocking assignments to one variable
  always @(negedge clk) begin
    if (random_trim && ($urandom_range(0, 15) == 0)) begin
      trim = random_trim_value();
    end
  end

  // Clock steps with one-clock requests
  task automatic next_clock(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      reg_req = idle_req();
    end
  endtask

  task automatic host_write(input logic [11:0] group, input logic [63:0] value,
                            input logic [7:0] wstrb = 8'hFF);
    reg_req       = '0;
    reg_req.wr    = 1'b1;
    reg_req.addr  = {group[11:3], 1'b1};
    reg_req.wdata = written_bytes(value, wstrb);
    reg_req.wstrb = wstrb;
    reg_req.dg    = 1'($urandom_range(0, 1));
  endtask

  // Write OFFSET so that it changes by delta
  task automatic offset_step(input logic [63:0] delta);
    host_write(REG_OFFSET_LO, offset_reg + delta);
  endtask

  task automatic offset_write(input logic [63:0] value, input logic [7:0] wstrb);
    host_write(REG_OFFSET_LO, value, wstrb);
  endtask

  task automatic load(input logic [63:0] value);
    host_write(REG_LOAD_LO, value);
  endtask

  task automatic host_step(input logic [63:0] delta);
    host_write(REG_STEP_LO, delta);
  endtask

  // Test bookkeeping
  task automatic begin_test(input string name);
    test_name = name;
    test_errors_at_start = error_count;
    $display("[%0d] test %s", cycle_count, name);
  endtask

  task automatic end_test();
    next_clock(6);
    if (error_count == test_errors_at_start) begin
      tests_passed++;
      $display("[%0d] test %s passed", cycle_count, test_name);
    end else begin
      tests_failed++;
      $display("[%0d] test %s FAILED (%0d mismatches)", cycle_count, test_name,
               error_count - test_errors_at_start);
    end
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) mismatch(what);
  endtask

  task automatic apply_reset(input int cycles = 3);
    @(negedge clk);
    rst_n = 1'b0;
    next_clock(cycles);
    rst_n = 1'b1;
  endtask

  // Reset state and free running at the nominal increment
  task automatic test_reset_and_run();
    begin_test("reset_and_run");
    trim = '0;
    apply_reset();
    expect_true(time_out == '0, "time not zero after reset");
    next_clock(1000);
    expect_true(time_out.ns == 64'd1875 && time_out.frac == 32'h0, $sformatf(
                "1000 nominal ticks gave %0d ns + %h", time_out.ns, time_out.frac));
    end_test();
  endtask

  // Steps landing at every offset of the carry window
  task automatic sweep_window(input int kind, input logic [63:0] delta, input logic [31:0] hi_word);
    for (int lead = 0; lead < 12; lead++) begin
      load({hi_word, 32'hFFFF_FFF4});
      next_clock(1);
      next_clock(lead);
      case (kind)
        0: load({hi_word ^ 32'h0000_0100, 32'hFFFF_FFFF - 32'(lead)});
        1: host_step(delta);
        default: offset_step(delta);
      endcase
      next_clock(12);
    end
  endtask

  task automatic test_window_steps();
    logic [63:0] deltas[6];
    deltas = '{
        64'hFFFF_FFFF_FFFF_FFFF,
        64'd1,
        TWO_POW_32,
        -TWO_POW_32,
        64'hFFFF_FFFF,
        64'hFFFF_FFFE
    };
    begin_test("window_steps");
    for (int d = 0; d < 6; d++) begin
      sweep_window(1, deltas[d], 32'h0000_0007);
      sweep_window(1, deltas[d], 32'hFFFF_FFFF);
    end
    end_test();
  endtask

  task automatic test_window_offsets();
    logic [63:0] deltas[6];
    deltas = '{
        64'hFFFF_FFFF_FFFF_FFFF,
        64'd1,
        TWO_POW_32,
        -TWO_POW_32,
        64'hFFFF_FFFF,
        64'h8000_0000_0000_0000
    };
    begin_test("window_offsets");
    for (int d = 0; d < 6; d++) begin
      sweep_window(2, deltas[d], 32'h0000_0007);
      sweep_window(2, deltas[d], 32'hFFFF_FFFF);
    end
    end_test();
  endtask

  task automatic test_window_loads();
    begin_test("window_loads");
    sweep_window(0, '0, 32'h0000_0007);
    sweep_window(0, '0, 32'hFFFF_FFFF);
    for (int k = 0; k < 4; k++) begin
      load({32'h1234_5678, 32'hFFFF_FFFF - 32'(k)});
      next_clock(10);
    end
    end_test();
  endtask

  // Steps of zero do not land, a load of zero does
  task automatic test_zero_steps();
    int steps_seen;
    begin_test("zero_steps");
    load(64'h0000_0001_FFFF_FFF0);
    next_clock(8);
    steps_seen = 0;
    host_step(64'h0);
    next_clock(1);
    offset_step(64'h0);
    next_clock(1);
    host_write(REG_STEP_LO, 64'h0000_0000_FFFF_FFFF, 8'hF0);
    next_clock(1);
    host_write(REG_STEP_LO, 64'hFFFF_FFFF_0000_0000, 8'h0F);
    next_clock(1);
    host_write(REG_STEP_LO, 64'h0000_0000_0000_0005, 8'h0F);
    next_clock(1);
    host_write(REG_STEP_LO, 64'h0000_0000_0000_0000, 8'h00);
    next_clock(1);
    offset_write(offset_reg, 8'h5A);
    next_clock(1);
    offset_write(64'h0, 8'h00);
    next_clock(1);
    host_step(64'h0);
    next_clock(1);
    offset_step(64'h0);
    for (int i = 0; i < 10; i++) begin
      next_clock(1);
      steps_seen += int'(step_out);
    end
    expect_true(steps_seen == 0, "a zero step raised the strobe");
    load(64'h0);
    next_clock(3);
    expect_true(step_out, "load of zero did not strobe");
    next_clock(4);
    host_write(REG_STEP_LO, 64'hAB00_0000_0000_00CD, 8'h81);
    next_clock(8);
    host_write(REG_LOAD_LO, 64'h1234_5678_9ABC_DEF0, 8'h3C);
    next_clock(8);
    end_test();
  endtask

  // Host and offset requests in adjacent clocks, partial OFFSET writes
  task automatic test_collisions();
    begin_test("collisions");
    load(64'h0000_0003_FFFF_FFF0);
    next_clock(4);
    host_step(64'd100);
    next_clock(1);
    offset_step(-64'd40);
    next_clock(8);
    load(64'h0000_0010_FFFF_FFFD);
    next_clock(1);
    offset_step(64'd7);
    next_clock(8);
    offset_step(64'd12345);
    next_clock(1);
    host_step(-64'd12345);
    next_clock(8);
    for (int gap = 0; gap < 4; gap++) begin
      load(64'h0000_0020_FFFF_FFF8);
      next_clock(1);
      next_clock(gap);
      offset_step(64'd9);
      next_clock(1);
      next_clock(gap);
      host_step(-64'd3);
      next_clock(1);
      next_clock(gap);
      load(64'h0000_0030_FFFF_FFFE);
      next_clock(1);
      offset_step(TWO_POW_32);
      next_clock(1);
      host_step(64'd2);
      next_clock(1);
      offset_step(-TWO_POW_32);
      next_clock(10);
    end

    // Byte writes of OFFSET step by the bytes they change, back to back
    offset_write(64'h8000_0000_0000_0000, 8'hFF);
    next_clock(1);
    offset_write(64'h0000_0000_FFFF_FFFF, 8'h0F);
    next_clock(1);
    offset_write(64'hFFFF_FFFF_0000_0000, 8'hF0);
    next_clock(1);
    offset_write(64'h0000_0000_0000_0000, 8'h0F);
    next_clock(1);
    offset_write(64'h0000_0000_0000_0000, 8'hF0);
    next_clock(1);
    for (int i = 0; i < 40; i++) begin
      offset_write({$urandom, $urandom}, 8'($urandom));
      next_clock(1);
    end
    for (int i = 0; i < 40; i++) begin
      case (i % 3)
        0: host_step(64'($signed($urandom_range(0, 20)) - 10));
        1: offset_step(64'($signed($urandom_range(0, 20)) - 10));
        default: ;
      endcase
      next_clock(1);
    end
    end_test();
  endtask

  // Trim changes and the trim register
  task automatic test_trim();
    begin_test("trim");
    random_trim = 1'b0;
    @(negedge clk);
    trim = TRIM_W'(TRIM_CLAMP_MAX);
    next_clock(50);
    trim = -TRIM_W'(TRIM_CLAMP_MAX);
    next_clock(50);
    for (int i = 0; i < 200; i++) begin
      trim = random_trim_value();
      next_clock(1);
    end
    random_trim = 1'b1;
    next_clock(2000);
    end_test();
  endtask

  // Reset with requests staged, and a request right after reset
  task automatic test_reset_midway();
    begin_test("reset_midway");
    random_trim = 1'b1;
    for (int at = 0; at < 4; at++) begin
      host_step(64'd1000);
      next_clock(1);
      offset_step(64'd77);
      next_clock(1);
      next_clock(at);
      rst_n = 1'b0;
      next_clock(1);
      rst_n = 1'b1;
      host_step(64'd500);
      next_clock(1);
      offset_step(-64'd2);
      next_clock(1);
      next_clock(10);
      expect_true(time_out.ns > 64'd498, "request after reset lost");
    end
    rst_n = 1'b0;
    next_clock(2);
    load(64'hDEAD_BEEF_0000_0000);
    next_clock(1);
    rst_n = 1'b1;
    load(64'h0000_0000_FFFF_FFFE);
    next_clock(20);
    end_test();
  endtask

  // Random traffic
  task automatic test_random();
    logic [63:0] value;
    begin_test("random");
    random_trim = 1'b1;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      case ($urandom_range(
          0, 15
      ))
        0: load({$urandom, 32'hFFFF_FFF0 | 32'($urandom_range(0, 15))});
        1: load({$urandom, $urandom});
        2: host_step({$urandom, $urandom});
        3: host_step(64'($signed($urandom_range(0, 8)) - 4));
        4: offset_step({$urandom, $urandom});
        5: offset_step(64'($signed($urandom_range(0, 8)) - 4));
        6: offset_write({$urandom, $urandom}, 8'($urandom));
        7: begin
          value = {$urandom, $urandom};
          host_write(($urandom_range(0, 1) == 0) ? REG_LOAD_LO : REG_STEP_LO, value, 8'($urandom));
        end
        default: ;
      endcase
      next_clock(1);
      if ($urandom_range(0, 4999) == 0) begin
        rst_n = 1'b0;
        next_clock($urandom_range(1, 3));
        rst_n = 1'b1;
      end
    end
    end_test();
  endtask

  // Window coverage must have been reached
  task automatic test_window_coverage();
    string kinds[3] = '{"load", "host step", "offset step"};
    begin_test("window_coverage");
    for (int k = 0; k < 3; k++) begin
      $display("  %s: wrap before landing %0d, at landing %0d, after landing %0d", kinds[k],
               wrap_before_landing[k], wrap_at_landing[k], wrap_after_landing[k]);
      expect_true(wrap_before_landing[k] > 0, $sformatf("%s never landed after a wrap", kinds[k]));
      expect_true(wrap_after_landing[k] > 0, $sformatf("%s never landed before a wrap", kinds[k]));
      if (k != 0) begin
        expect_true(wrap_at_landing[k] > 0, $sformatf("%s never carried at landing", kinds[k]));
      end
    end
    end_test();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    trim = '0;
    reg_req = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    checking = 1'b1;

    test_reset_and_run();
    test_window_steps();
    test_window_offsets();
    test_window_loads();
    test_zero_steps();
    test_collisions();
    test_trim();
    test_reset_midway();
    test_window_coverage();
    test_random();

    $display("%0d checks, %0d mismatches", check_count, error_count);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "time base unit test failed");
    end
    $finish;
  end

endmodule
