// Otley-DC three-node line testbench

`timescale 1ns / 1fs

module tb_line;

  import odc_pkg::*;
  import odc_tb_pkg::*;

  parameter int NUM_PORTS = 4;
  parameter bit SYNC1_EN = 1'b1;
  parameter int NUM_LATCH = 2;
  parameter bit FINE_EN = 1'b1;
  parameter bit HOLDOVER_EN = 1'b1;
  parameter bit LOOP_DIFF_EN = 1'b1;
  parameter bit GBE_EN = 1'b1;
  parameter bit RING_EN = 1'b1;
  parameter bit PTP_EN = 1'b1;

  localparam int NODES = 3;
  localparam real TICK_NS = 1.875;

  // Node clocks and the oscillators behind them, times in true ns
  logic     [NODES-1:0] clk;
  bit                   clock_run = 1'b0;
  real                  osc_ppm             [NODES];
  real                  edge_prev           [NODES];
  real                  edge_last           [NODES];
  real                  edge_next           [NODES];
  systime_t             time_at_edge        [NODES];

  // Ports of the units that the checks and records observe
  systime_t             node_time           [NODES];
  logic     [     31:0] node_trim           [NODES];
  logic                 node_tdiff_valid    [NODES];
  logic     [     31:0] node_tdiff          [NODES];

  // SYNC0 settings that the invariant checks follow
  logic                 sync_active         [NODES];
  logic     [     63:0] sync_start          [NODES];
  logic     [     31:0] sync_cycle          [NODES];

  virtual odc_tb_if     vif                 [NODES];

  `include "odc_line_env.svh"
  `include "odc_ring_env.svh"
  `include "odc_line_ptp.svh"

  for (genvar n = 0; n < NODES; n++) begin : g_node
    odc_tb_if tb_if (.clk(clk[n]));

    odc_top #(
        .NUM_PORTS   (NUM_PORTS),
        .SYNC1_EN    (SYNC1_EN),
        .NUM_LATCH   (NUM_LATCH),
        .FINE_EN     (FINE_EN),
        .HOLDOVER_EN (HOLDOVER_EN),
        .LOOP_DIFF_EN(LOOP_DIFF_EN),
        .GBE_EN      (GBE_EN),
        .RING_EN     (RING_EN),
        .PTP_EN      (PTP_EN)
    ) dut (
        .i_clk         (clk[n]),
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

    // Unit ports read by hierarchical reference
    assign node_time[n] = dut.u_timebase.o_time;
    assign node_trim[n] = dut.u_timebase.i_trim;
    assign node_tdiff_valid[n] = dut.u_dgram.o_tdiff_valid;
    assign node_tdiff[n] = dut.u_dgram.o_tdiff;

    odc_line_checks #(
        .FINE_EN(FINE_EN),
        .NODE   (n)
    ) u_checks (
        .i_clk        (clk[n]),
        .i_rst_n      (tb_if.rst_n),
        .i_time       (dut.u_timebase.o_time),
        .i_step       (dut.u_timebase.o_step),
        .i_trim       (dut.u_timebase.i_trim),
        .i_reg_req    (dut.u_timebase.i_reg_req),
        .i_servo_cmd  (dut.u_monitor.o_servo_cmd),
        .i_sync_active(sync_active[n]),
        .i_sync_start (sync_start[n]),
        .i_sync_cycle (sync_cycle[n]),
        .i_sync0      (tb_if.sync0),
        .i_sync0_fine (tb_if.sync0_fine),
        .i_dg_valid   (tb_if.dg_valid),
        .i_dg_read    (tb_if.dg_read),
        .i_dg_rvalid  (tb_if.dg_rvalid),
        .i_dg_rdata   (tb_if.dg_rdata)
    );

    // Rising edge at edge_next, falling edge half a period later. The edges
    // are counted in whole femtoseconds and a fraction, because adding the
    // period to a time in ns drifts by up to 1 ps every 100,000 ticks.
    initial begin
      real    period_fs;
      real    next_frac;
      longint next_fs;
      longint whole;
      clk[n] = 1'b0;
      wait (clock_run);
      next_fs = longint'($floor(edge_next[n] * 1.0e6));
      next_frac = edge_next[n] * 1.0e6 - real'(next_fs);
      forever begin
        #(edge_next[n] - $realtime);
        edge_prev[n] = edge_last[n];
        edge_last[n] = edge_next[n];
        time_at_edge[n] = node_time[n];
        period_fs = TICK_NS * 1.0e6 / (1.0 + osc_ppm[n] * 1.0e-6);
        next_frac += period_fs;
        whole = longint'($floor(next_frac));
        next_fs += whole;
        next_frac -= real'(whole);
        edge_next[n] = (real'(next_fs) + next_frac) * 1.0e-6;
        clk[n] = 1'b1;
        #(edge_last[n] + 0.5e-6 * period_fs - $realtime);
        clk[n] = 1'b0;
      end
    end

    // Record each applied difference, the trim its update starts from (clock
    // j + 2) and the trim it presents (clock j + SERVO_LATENCY), each sampled
    // at the edge that ends that clock
    initial begin
      line_update_t update;
      forever begin
        @(posedge node_tdiff_valid[n]);
        @(posedge clk[n]);
        update.t_apply = edge_last[n];
        update.e = node_tdiff[n];
        repeat (2) @(posedge clk[n]);
        update.trim_before = node_trim[n];
        repeat (SERVO_LATENCY - 2) @(posedge clk[n]);
        update.trim = node_trim[n];
        updates[n].push_back(update);
      end
    end

    // Record rising SYNC0 output changes with their fine codes
    initial begin
      line_pin_t pin;
      forever begin
        @(posedge tb_if.sync0);
        @(negedge clk[n]);
        if (tb_if.sync0 === 1'b1) begin
          pin.edge_time = edge_last[n];
          pin.tick = edge_last[n] - edge_prev[n];
          pin.code = FINE_EN ? tb_if.sync0_fine : 4'd0;
          pin.ppm = osc_ppm[n];
          sync_pins[n].push_back(pin);
        end
      end
    end
  end

  `include "odc_line_tests.svh"
  `include "odc_ring_tests.svh"

  // Stop a run that hangs, in microseconds of true time
  initial begin
    real watchdog_us;
    if (!$value$plusargs("WATCHDOG_US=%f", watchdog_us)) watchdog_us = 400_000.0;
    #(watchdog_us * 1000.0);
    chk.check(1'b0, $sformatf("watchdog after %0.0f us", watchdog_us));
    chk.close();
    $fatal(1, "watchdog expired after %0.0f us", watchdog_us);
  end

  // Run the test named by +TEST
  initial begin
    string test_name;
    bit    found;

    chk = new();
    vif[0] = g_node[0].tb_if;
    vif[1] = g_node[1].tb_if;
    vif[2] = g_node[2].tb_if;
    for (int n = 0; n < NODES; n++) begin
      vif[n].idle_inputs();
      vif[n].rst_n = 1'b0;
      sync_active[n] = 1'b0;
      sync_start[n] = '0;
      sync_cycle[n] = '0;
      apb[n] = new(vif[n]);
      apb_lock[n] = new(1);
      clk_rst[n] = new(vif[n]);
    end

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = {"build/line/", test_name};
    chk.test_name = test_name;
    $display("tb_line: test %s, NUM_PORTS %0d SYNC1_EN %0d NUM_LATCH %0d FINE_EN %0d HOLDOVER_EN %0d GBE_EN %0d PTP_EN %0d",
             test_name, NUM_PORTS, SYNC1_EN, NUM_LATCH, FINE_EN, HOLDOVER_EN, GBE_EN, PTP_EN);

    found = 1'b1;
    case (test_name)
      "line_smoke": line_smoke();
      "line_accuracy": line_accuracy();
      "line_lock": line_lock();
      "line_jitter": line_jitter();
      "line_holdover": line_holdover();
      "line_ref_rw": line_ref_rw();
      "line_gap": line_gap();
      "line_speed": line_speed();
      "line_ring_break": line_ring_break();
      "line_ring_master": line_ring_master();
      default: found = 1'b0;
    endcase
    if (!found) $fatal(1, "unknown test %s", test_name);

    line_close();
    $finish;
  end

  // Watch the ring's followers after the first lock
  initial ring_watch();

  // Run the PTP stack of +PTP_NODE
  initial ptp_main();

endmodule
