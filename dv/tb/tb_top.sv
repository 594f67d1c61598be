// Otley-DC top-level testbench

module tb_top;

  import odc_pkg::*;
  import odc_tb_pkg::*;
  import odc_model_pkg::*;

  parameter int NUM_PORTS = 4;
  parameter bit SYNC1_EN = 1'b1;
  parameter int NUM_LATCH = 2;
  parameter bit FINE_EN = 1'b1;
  parameter bit HOLDOVER_EN = 1'b1;
  parameter bit LOOP_DIFF_EN = 1'b1;
  parameter bit GBE_EN = 1'b1;
  parameter bit RING_EN = 1'b1;
  parameter bit PTP_EN = 1'b1;
  parameter logic [31:0] FWD_DEFAULT = 32'h0000_0000;
  parameter logic [31:0] RFWD_DEFAULT = 32'h0000_0000;

  localparam int unsigned DEFAULT_WATCHDOG = 2_000_000;

  logic clk;

  // Clock, two time units a period
  initial clk = 1'b0;
  always #1 clk = ~clk;

  odc_tb_if tb_if (.clk(clk));

  odc_top #(
      .NUM_PORTS   (NUM_PORTS),
      .SYNC1_EN    (SYNC1_EN),
      .NUM_LATCH   (NUM_LATCH),
      .FINE_EN     (FINE_EN),
      .HOLDOVER_EN (HOLDOVER_EN),
      .LOOP_DIFF_EN(LOOP_DIFF_EN),
      .GBE_EN      (GBE_EN),
      .RING_EN     (RING_EN),
      .PTP_EN      (PTP_EN),
      .FWD_DEFAULT (FWD_DEFAULT),
      .RFWD_DEFAULT(RFWD_DEFAULT)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (tb_if.rst_n),
      .i_psel        (tb_if.psel),
      .i_penable     (tb_if.penable),
      .i_pwrite      (tb_if.pwrite),
      .i_paddr       (tb_if.paddr),
      .i_pwdata      (tb_if.pwdata),
      .i_pstrb       (tb_if.pstrb),
      .i_pprot       (tb_if.pprot),
      .o_prdata      (tb_if.prdata),
      .o_pready      (tb_if.pready),
      .o_pslverr     (tb_if.pslverr),
      .o_irq         (tb_if.irq),
      .i_sof_valid   (tb_if.sof_valid),
      .i_sof_gbe     (tb_if.sof_gbe),
      .i_sof_phase   (tb_if.sof_phase),
      .i_link        (tb_if.link),
      .i_dg_valid    (tb_if.dg_valid),
      .i_dg_addr     (tb_if.dg_addr),
      .i_dg_read     (tb_if.dg_read),
      .i_dg_write    (tb_if.dg_write),
      .i_dg_wdata    (tb_if.dg_wdata),
      .o_dg_rdata    (tb_if.dg_rdata),
      .o_dg_rvalid   (tb_if.dg_rvalid),
      .i_dg_frame_end(tb_if.dg_frame_end),
      .i_dg_frame_ok (tb_if.dg_frame_ok),
      .i_dg_frame_circ(tb_if.dg_frame_circ),
      .o_sync0       (tb_if.sync0),
      .o_sync0_fine  (tb_if.sync0_fine),
      .o_sync1       (tb_if.sync1),
      .o_sync1_fine  (tb_if.sync1_fine),
      .i_latch       (tb_if.latch),
      .i_latch_fine  (tb_if.latch_fine)
  );

  // Shared environment for every test group
  odc_checker     chk;
  odc_clock_reset clk_rst;
  odc_apb_driver  apb;
  odc_time_model  tmodel;

  // Outputs held low while reset is sampled low, from the second edge of it
  bit             reset_check_en = 1'b1;
  logic           rst_n_prev;

  always @(posedge clk) begin
    if (reset_check_en && chk != null && tb_if.rst_n === 1'b0 && rst_n_prev === 1'b0) begin
      chk.check(
          {tb_if.pready, tb_if.irq, tb_if.sync0, tb_if.sync1, tb_if.sync0_fine,
                 tb_if.sync1_fine, tb_if.dg_rvalid} === '0,
          $sformatf(
          "outputs low in reset at edge %0d (pready %b irq %b sync %b%b dg_rvalid %b)",
          tb_if.cycle + 1,
          tb_if.pready,
          tb_if.irq,
          tb_if.sync0,
          tb_if.sync1,
          tb_if.dg_rvalid
          ));
    end
    rst_n_prev <= tb_if.rst_n;
  end

  // Stop a run that hangs
  longint unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = DEFAULT_WATCHDOG;
    wait (tb_if.cycle >= watchdog_limit);
    if (chk != null) begin
      chk.check(1'b0, $sformatf("watchdog after %0d clocks", watchdog_limit));
      chk.close();
    end
    $fatal(1, "watchdog expired after %0d clocks", watchdog_limit);
  end

  `include "tests_host.svh"
  `include "tests_frame.svh"
  `include "tests_sync.svh"
  `include "tests_latch.svh"
  `include "tests_servo.svh"
  `include "tests_irq.svh"
  `include "tests_gbe.svh"
  `include "tests_ring.svh"
  `include "tests_ptp.svh"

  // Run the test named by +TEST
  initial begin
    string test_name;
    bit    found;

    chk = new();
    clk_rst = new(tb_if);
    apb = new(tb_if);
    tmodel = new();

    tb_if.idle_inputs();
    tb_if.rst_n = 1'b0;

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    chk.test_name = test_name;
    if (!$value$plusargs("MAX_ERRORS=%d", chk.quiet_after)) chk.quiet_after = 50;
    $display(
        "tb_top: test %s, NUM_PORTS %0d SYNC1_EN %0d NUM_LATCH %0d FINE_EN %0d HOLDOVER_EN %0d LOOP_DIFF_EN %0d GBE_EN %0d RING_EN %0d PTP_EN %0d FWD_DEFAULT 0x%08h RFWD_DEFAULT 0x%08h",
        test_name, NUM_PORTS, SYNC1_EN, NUM_LATCH, FINE_EN, HOLDOVER_EN, LOOP_DIFF_EN, GBE_EN,
        RING_EN, PTP_EN, FWD_DEFAULT, RFWD_DEFAULT);

    found = 1'b0;
    run_host_test(test_name, found);
    if (!found) run_frame_test(test_name, found);
    if (!found) run_sync_test(test_name, found);
    if (!found) run_latch_test(test_name, found);
    if (!found) run_servo_test(test_name, found);
    if (!found) run_irq_test(test_name, found);
    if (!found) run_gbe_test(test_name, found);
    if (!found) run_ring_test(test_name, found);
    if (!found) run_ptp_test(test_name, found);
    if (!found) $fatal(1, "unknown test %s", test_name);

    clk_rst.clocks(4);
    if (apb.timeouts != 0) chk.check(1'b0, $sformatf("%0d APB accesses timed out", apb.timeouts));
    chk.close();
    $finish;
  end

endmodule
