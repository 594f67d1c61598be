// Otley-DC testbench classes

package odc_tb_pkg;

  import odc_pkg::*;

  // Pass and failure counts
  class odc_checker;
    int unsigned passed;
    int unsigned failed;
    int unsigned quiet_after;
    string       test_name;

    function new();
      passed = 0;
      failed = 0;
      quiet_after = 50;
      test_name = "";
    endfunction

    function void note(string text);
      $display("[%0t] %s: %s", $time, test_name, text);
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        if (failed <= quiet_after) $error("%s: FAIL %s", test_name, what);
      end
    endfunction

    // Compare up to 128 bits and refuse X or Z in either value
    function void check_eq(string what, logic [127:0] seen, logic [127:0] expected);
      bit same;
      same = !$isunknown(seen) && !$isunknown(expected) && (seen == expected);
      check(same, $sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    endfunction

    function void check_known(string what, logic [127:0] seen);
      check(!$isunknown(seen), $sformatf("%s: unknown value 0x%0h", what, seen));
    endfunction

    function bit ok();
      return failed == 0 && passed != 0;
    endfunction

    // Print the closing line; a run with no check at all counts as a failure
    function void close();
      if (passed == 0 && failed == 0) begin
        failed = 1;
        $error("%s: no check ran", test_name);
      end
      $display("%0d passed, %0d failed", passed, failed);
    endfunction
  endclass

  // Clock and reset helper
  class odc_clock_reset;
    virtual odc_tb_if vif;

    function new(virtual odc_tb_if vif);
      this.vif = vif;
    endfunction

    // Return in the low phase of the clock, where inputs are driven
    task automatic drive_point();
      if (vif.clk !== 1'b0) @(negedge vif.clk);
    endtask

    task automatic clocks(int unsigned count);
      repeat (count) @(negedge vif.clk);
    endtask

    // Return in the low phase before rising edge number edge_number
    task automatic before_edge(longint unsigned edge_number);
      drive_point();
      if (vif.cycle + 1 > edge_number) begin
        $error("before_edge: edge %0d has passed (now %0d)", edge_number, vif.cycle);
        return;
      end
      while (vif.cycle + 1 < edge_number) @(negedge vif.clk);
    endtask

    // Hold reset for the given clocks and return at the drive point of the
    // first rising edge that samples it released, which is vif.cycle + 1
    task automatic reset(int unsigned count = 8);
      drive_point();
      vif.rst_n = 1'b0;
      repeat (count) @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    task automatic assert_reset();
      drive_point();
      vif.rst_n = 1'b0;
    endtask

    task automatic release_reset();
      drive_point();
      vif.rst_n = 1'b1;
    endtask
  endclass

  // One APB access and its outcome
  typedef struct {
    bit              write;
    logic [11:0]     addr;
    logic [31:0]     wdata;
    logic [3:0]      strb;
    logic [31:0]     rdata;
    logic            slverr;
    longint unsigned setup_edge;
    longint unsigned done_edge;
    int unsigned     waits;
    bit              completed;
  } apb_result_t;

  // APB4 requester
  class odc_apb_driver;
    virtual odc_tb_if vif;
    int unsigned      max_waits;
    bit               abort;
    apb_result_t      last;
    int unsigned      timeouts;

    function new(virtual odc_tb_if vif);
      this.vif = vif;
      max_waits = 64;
      abort = 1'b0;
      timeouts = 0;
    endfunction

    // Drive the setup phase in the current low phase (or the next one) and
    // wait for pready in the access phase. A set abort flag or max_waits
    // clocks without pready end the access with completed = 0.
    task automatic access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                           output apb_result_t result);
      result = '{default: '0};
      result.write = write;
      result.addr = addr;
      result.wdata = wdata;
      result.strb = write ? strb : 4'h0;
      result.rdata = 'x;
      result.slverr = 1'b0;

      if (vif.clk !== 1'b0) @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : $urandom;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'($urandom);
      result.setup_edge = vif.cycle + 1;

      @(negedge vif.clk);
      vif.penable = 1'b1;

      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1 && vif.rst_n === 1'b1) begin
          result.rdata = vif.prdata;
          result.slverr = vif.pslverr;
          result.done_edge = vif.cycle + 1;
          result.completed = 1'b1;
          break;
        end
        result.waits++;
        if (abort || result.waits > max_waits) break;
      end

      if (!result.completed && !abort) begin
        timeouts++;
        $error("APB %s 0x%03h: no pready within %0d clocks", write ? "write" : "read", addr,
               max_waits);
      end

      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      last = result;
    endtask

    task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                         output logic slverr);
      apb_result_t result;
      access (1'b1, addr, data, strb, result);
      slverr = result.completed ? result.slverr : 1'bx;
    endtask

    task automatic read(logic [11:0] addr, output logic [31:0] data, output logic slverr);
      apb_result_t result;
      access (1'b0, addr, '0, 4'h0, result);
      data   = result.rdata;
      slverr = result.completed ? result.slverr : 1'bx;
    endtask

    // Low word then high word, as software does
    task automatic write64(logic [11:0] addr, logic [63:0] data, output logic slverr);
      logic slverr_low;
      logic slverr_high;
      write(addr, data[31:0], 4'hF, slverr_low);
      write(addr + 12'h4, data[63:32], 4'hF, slverr_high);
      slverr = slverr_low | slverr_high;
    endtask

    task automatic read64(logic [11:0] addr, output logic [63:0] data, output logic slverr);
      logic slverr_low;
      logic slverr_high;
      read(addr, data[31:0], slverr_low);
      read(addr + 12'h4, data[63:32], slverr_high);
      slverr = slverr_low | slverr_high;
    endtask
  endclass

endpackage
