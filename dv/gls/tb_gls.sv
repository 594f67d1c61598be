// Otley-DC gate-level testbench

module tb_gls;

  import odc_pkg::*;
  import odc_tb_pkg::*;
  import odc_model_pkg::*;

  // Build of the netlist, for the expected values only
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

  localparam int unsigned WATCHDOG = 200_000;

  logic clk;

  // Clock, two time units a period
  initial clk = 1'b0;
  always #1 clk = ~clk;

  odc_tb_if tb_if (.clk(clk));

  odc_top dut (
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

  odc_checker             chk;
  odc_clock_reset         clk_rst;
  odc_apb_driver          apb;
  odc_time_model          tmodel;

  logic                   rst_n_prev;
  bit                     reset_seen;
  longint unsigned        known_checked;

  // Control outputs under check
  logic            [12:0] control_outputs;
  assign control_outputs = {
    tb_if.pready,
    tb_if.pslverr,
    tb_if.irq,
    tb_if.sync0,
    tb_if.sync1,
    tb_if.sync0_fine,
    tb_if.sync1_fine,
    tb_if.dg_rvalid
  };

  // Check the control outputs known from the second reset edge on
  // Outputs before that edge still show the state the netlist powered up in.
  always @(posedge clk) begin
    if (tb_if.rst_n === 1'b0 && rst_n_prev === 1'b0) reset_seen = 1'b1;
    if (chk != null && reset_seen) begin
      known_checked++;
      if ($isunknown(control_outputs))
        chk.check(1'b0, $sformatf(
                  "control outputs unknown at edge %0d: %b", tb_if.cycle + 1, control_outputs));
    end
    rst_n_prev <= tb_if.rst_n;
  end

  // Stop a run that hangs
  initial begin
    wait (tb_if.cycle >= WATCHDOG);
    if (chk != null) begin
      chk.check(1'b0, $sformatf("watchdog after %0d clocks", WATCHDOG));
      chk.close();
    end
    $fatal(1, "watchdog expired after %0d clocks", WATCHDOG);
  end

  // Report whether the PTP domain is built
  function automatic bit ptp_build();
    return PTP_EN;
  endfunction

  `include "tests_host.svh"
  `include "tests_frame.svh"
  // Read for the LATCH, gigabit and ring helpers that frame tests call
  `include "tests_latch.svh"
  `include "tests_gbe.svh"
  `include "tests_ring.svh"

  // Run the host or frame test named by +TEST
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
    chk.test_name   = test_name;
    chk.quiet_after = 50;
    $display(
        "tb_gls: gate-level test %s from unknown state, NUM_PORTS %0d SYNC1_EN %0d NUM_LATCH %0d FINE_EN %0d HOLDOVER_EN %0d LOOP_DIFF_EN %0d",
        test_name, NUM_PORTS, SYNC1_EN, NUM_LATCH, FINE_EN, HOLDOVER_EN, LOOP_DIFF_EN);

    found = 1'b0;
    run_host_test(test_name, found);
    if (!found) run_frame_test(test_name, found);
    if (!found) $fatal(1, "unknown test %s", test_name);

    clk_rst.clocks(4);
    if (apb.timeouts != 0) chk.check(1'b0, $sformatf("%0d APB accesses timed out", apb.timeouts));
    chk.check(reset_seen && known_checked > 0, $sformatf(
              "control outputs checked for unknown values in %0d clocks", known_checked));
    chk.close();
    $finish;
  end

endmodule
