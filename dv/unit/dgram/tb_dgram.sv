// Time-datagram engine unit testbench

module tb_dgram #(
    parameter bit GBE_EN = 1'b1
);
  import odc_pkg::*;

  localparam int WATCHDOG = 200_000;

  // Clock and reset
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  // Unit ports
  logic             sof;
  logic             sof_gbe;
  logic             dg_valid;
  logic      [11:0] dg_addr;
  logic             dg_read;
  logic             dg_write;
  logic      [ 7:0] dg_wdata;
  logic      [ 7:0] dg_rdata;
  logic             dg_rvalid;
  logic             frame_end;
  logic             frame_ok;
  ctrl_t            ctrl;
  logic             step;
  reg_req_t         path_req;
  reg_rsp_t         unit_rsp;
  reg_req_t         dg_req;
  logic      [63:0] path_rdata;
  logic             seq_req;
  logic             seq_gnt;
  seq_opnd_t        seq_opnd;
  seq_res_t         seq_res;
  logic      [31:0] delay_out;
  logic      [63:0] offset_out;
  logic             tdiff_valid;
  logic      [31:0] tdiff;
  logic             irq_tdiff;
  logic             irq_err;

  odc_dgram #(
      .GBE_EN(GBE_EN)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sof         (sof),
      .i_sof_gbe     (sof_gbe),
      .i_dg_valid    (dg_valid),
      .i_dg_addr     (dg_addr),
      .i_dg_read     (dg_read),
      .i_dg_write    (dg_write),
      .i_dg_wdata    (dg_wdata),
      .o_dg_rdata    (dg_rdata),
      .o_dg_rvalid   (dg_rvalid),
      .i_dg_frame_end(frame_end),
      .i_dg_frame_ok (frame_ok),
      .i_ctrl        (ctrl),
      .i_step        (step),
      .i_reg_req     (path_req),
      .o_reg_rsp     (unit_rsp),
      .o_dg_req      (dg_req),
      .i_dg_rdata    (path_rdata),
      .o_seq_req     (seq_req),
      .i_seq_gnt     (seq_gnt),
      .o_seq_opnd    (seq_opnd),
      .i_seq_res     (seq_res),
      .o_delay       (delay_out),
      .o_offset      (offset_out),
      .o_tdiff_valid (tdiff_valid),
      .o_tdiff       (tdiff),
      .o_irq_tdiff   (irq_tdiff),
      .o_irq_err     (irq_err)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("FAIL: %s", what);
    end
  endtask

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // Registers of other units, as a plain memory of 8-byte groups
  function automatic logic [63:0] other_group(input logic [11:3] group);
    return {7'h55, group, 16'hA5A5, 7'h2A, group, 16'h5A5A};
  endfunction

  // Register path: datagram first, then the host, one access per clock
  reg_req_t        host_req;
  bit              host_pending = 0;
  logic     [63:0] host_rdata;
  reg_req_t        arm_log          [$];
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_req   <= '0;
      path_rdata <= '0;
    end else begin
      if (dg_req.rd || dg_req.wr) begin
        path_req <= dg_req;
        path_req.dg <= 1'b1;
      end else if (host_pending) begin
        path_req <= host_req;
        host_pending = 0;
      end else path_req <= '0;
      // The path keeps the last datagram read for the engine, as the host interface does
      if (path_req.rd && path_req.dg) begin
        path_rdata <= unit_rsp.hit ? unit_rsp.rdata : other_group(path_req.addr[11:3]);
      end
      if (path_req.rd && !path_req.dg) begin
        host_rdata = unit_rsp.hit ? unit_rsp.rdata : other_group(path_req.addr[11:3]);
      end
      if (path_req.wr && path_req.addr[11:3] == REG_RX_ARM[11:3]) arm_log.push_back(path_req);
    end
  end

  task automatic host_write(input logic [11:0] addr, input logic [63:0] data,
                            input logic [7:0] strobes);
    @(negedge i_clk);
    host_req = '0;
    host_req.wr = 1'b1;
    host_req.addr = addr[11:2];
    host_req.wdata = data;
    host_req.wstrb = strobes;
    host_pending = 1;
    while (host_pending) @(negedge i_clk);
  endtask

  task automatic host_read(input logic [11:0] addr, output logic [63:0] data);
    @(negedge i_clk);
    host_req = '0;
    host_req.rd = 1'b1;
    host_req.addr = addr[11:2];
    host_pending = 1;
    while (host_pending) @(negedge i_clk);
    @(negedge i_clk);
    data = host_rdata;
  endtask

  // Log the clock of every datagram access on the path
  reg_req_t access_log  [$];
  longint   access_cycle[$];
  always @(posedge i_clk) begin
    if (i_rst_n && (dg_req.rd || dg_req.wr)) begin
      access_log.push_back(dg_req);
      access_cycle.push_back(cycle);
    end
  end

  // Behavioral sequencer: frame results after each start of frame, difference jobs after a
  // grant delay and a result latency that tests can set
  seq_res_t        res_q                 [$];
  longint          due_q                 [$];
  int              grant_state = 0;
  int              grant_wait = 0;
  int              tdiff_grant_delay = 0;
  int              tdiff_latency = 3;
  int              tdiff_jobs = 0;
  ts_t             frame_t0;
  ts_t             frame_comp;
  logic     [31:0] delay_mirror = '0;

  function automatic logic out_of_range(input ts_t value);
    return !(value[TS_W-1:31] == '0 || value[TS_W-1:31] == '1);
  endfunction

  task automatic push_result(input job_e job, input int sel, input bit last, input ts_t value,
                             input logic [1:0] flag, input longint due);
    seq_res_t r;
    r = '0;
    r.valid = 1'b1;
    r.job = job;
    r.sel = 2'(sel);
    r.last = last;
    r.value = value;
    r.flag = flag;
    res_q.push_back(r);
    due_q.push_back(due);
  endtask

  always @(posedge i_clk) begin
    seq_gnt <= '0;
    seq_res <= '0;
    if (!i_rst_n) begin
      grant_state = 0;
      res_q.delete();
      due_q.delete();
    end else begin
      if (res_q.size() > 0 && due_q[0] <= cycle) begin
        seq_res <= res_q.pop_front();
        void'(due_q.pop_front());
      end
      case (grant_state)
        0: begin
          if (seq_req) begin
            if (grant_wait < tdiff_grant_delay) grant_wait++;
            else begin
              seq_gnt <= 1'b1;
              grant_state = 1;
              grant_wait  = 0;
            end
          end
        end
        default: begin
          ts_t diff;
          tdiff_jobs++;
          diff = seq_opnd.a - seq_opnd.b;
          if (seq_opnd.mode[0]) diff = {{32{diff[39]}}, diff[39:0]};
          push_result(JOB_TDIFF, 0, 1'b1, diff, {1'b0, out_of_range(diff)}, cycle + tdiff_latency);
          grant_state = 0;
        end
      endcase
    end
  end

  // OFFSET and the offset in force take every write at the end of its path clock
  logic [63:0] offset_model = '0;
  int          offset_checks = 0;
  always @(posedge i_clk) begin
    if (!i_rst_n) offset_model <= '0;
    else begin
      offset_checks++;
      if (offset_out !== offset_model) begin
        check(1'b0, $sformatf("offset in force %h expected %h", offset_out, offset_model));
      end
      if (path_req.wr && path_req.addr[11:3] == REG_OFFSET_LO[11:3]) begin
        for (int b = 0; b < 8; b++) begin
          if (path_req.wstrb[b]) offset_model[8*b+:8] <= path_req.wdata[8*b+:8];
        end
      end
    end
  end

  // Count clocks in which a host clear of DG_IGNORED meets a datagram write byte
  int clear_meets_byte = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && path_req.wr && !path_req.dg && path_req.addr[11:3] == REG_DG_IGNORED[11:3]
        && |path_req.wstrb[7:4] && dg_valid && dg_write) begin
      clear_meets_byte++;
    end
  end

  // Read monitor with the fixed latency
  logic   [7:0] exp_data[$];
  longint       exp_due [$];
  always @(posedge i_clk) begin
    if (i_rst_n && dg_rvalid) begin
      if (exp_data.size() == 0) check(1'b0, "read data without a read");
      else begin
        logic [7:0] want;
        longint due;
        want = exp_data.pop_front();
        due  = exp_due.pop_front();
        check(due == cycle, $sformatf("read latency, byte due at %0d seen at %0d", due, cycle));
        check(dg_rdata == want, $sformatf("read byte %h expected %h", dg_rdata, want));
      end
    end
  end

  // Interrupt and servo monitors; every difference comes exactly 43 clocks after a frame end
  int tdiff_valid_count = 0;
  int irq_tdiff_count = 0;
  int irq_err_count = 0;
  longint last_irq_err_cycle = -1;
  logic [31:0] last_tdiff;
  longint last_end_cycle = -1000;
  always @(posedge i_clk) begin
    if (i_rst_n && frame_end) last_end_cycle <= cycle;
    if (i_rst_n && irq_tdiff) begin
      check(cycle == last_end_cycle + SEQ_BUDGET + 1, $sformatf(
            "difference raised %0d clocks after the frame end", cycle - last_end_cycle));
    end
    if (i_rst_n && tdiff_valid) begin
      tdiff_valid_count++;
      last_tdiff = tdiff;
    end
    if (i_rst_n && irq_tdiff) irq_tdiff_count++;
    if (i_rst_n && irq_err) irq_err_count++;
    if (i_rst_n && irq_err) last_irq_err_cycle <= cycle;
  end

  // Frame events, each in one clock
  task automatic idle(input int n);
    repeat (n) begin
      @(negedge i_clk);
      sof = 1'b0;
      sof_gbe = 1'($urandom());
      dg_valid = 1'b0;
      frame_end = 1'b0;
      step = 1'b0;
    end
  endtask

  task automatic start_frame(input int latency = 10, input bit speed = 1'b0);
    @(negedge i_clk);
    dg_valid = 1'b0;
    frame_end = 1'b0;
    sof = 1'b1;
    sof_gbe = speed;
    frame_t0 = {$urandom(), $urandom(), 8'($urandom())};
    frame_comp = frame_t0 - {40'b0, delay_mirror};
    push_result(JOB_FRAME, 0, 1'b0, frame_t0, 2'b00, cycle + latency);
    push_result(JOB_FRAME, 1, 1'b0, frame_comp, 2'b00, cycle + latency + 1);
    push_result(JOB_FRAME, 2, 1'b1, frame_t0 - 72'h1234, 2'b00, cycle + latency + 2);
    @(negedge i_clk);
    sof = 1'b0;
    sof_gbe = 1'($urandom());
  endtask

  task automatic end_frame(input bit ok);
    @(negedge i_clk);
    dg_valid  = 1'b0;
    frame_end = 1'b1;
    frame_ok  = ok;
    @(negedge i_clk);
    frame_end = 1'b0;
  endtask

  // Frame end with a byte slot in the same clock; returns the clock that samples both
  task automatic end_frame_with_byte(input bit ok, input logic [11:0] addr, input bit rd,
                                     input bit wr, input logic [7:0] wdata, input logic [7:0] want,
                                     output longint end_cycle);
    @(negedge i_clk);
    sof = 1'b0;
    frame_end = 1'b1;
    frame_ok = ok;
    dg_valid = 1'b1;
    dg_addr = addr;
    dg_read = rd;
    dg_write = wr;
    dg_wdata = wdata;
    end_cycle = cycle;
    if (rd) begin
      exp_data.push_back(want);
      exp_due.push_back(cycle + DG_RD_LATENCY);
    end
    @(negedge i_clk);
    frame_end = 1'b0;
    dg_valid  = 1'b0;
  endtask

  // Clock of the first logged access to ADDR's word at or after FROM, or -1
  function automatic longint access_at(input logic [11:0] addr, input longint from);
    for (int i = 0; i < access_log.size(); i++) begin
      if (access_cycle[i] >= from && access_log[i].addr == addr[11:2])
        return access_cycle[i] - from;
    end
    return -1;
  endfunction

  // One byte slot; a read expects WANT four clocks later
  task automatic byte_slot(input logic [11:0] addr, input bit rd, input bit wr,
                           input logic [7:0] wdata, input logic [7:0] want, input int gap = 0);
    @(negedge i_clk);
    sof = 1'b0;
    frame_end = 1'b0;
    dg_valid = 1'b1;
    dg_addr = addr;
    dg_read = rd;
    dg_write = wr;
    dg_wdata = wdata;
    if (rd) begin
      exp_data.push_back(want);
      exp_due.push_back(cycle + DG_RD_LATENCY);
    end
    @(negedge i_clk);
    dg_valid = 1'b0;
    if (gap > 0) idle(gap);
  endtask

  // Expected difference from the frame's compensated time and a written value
  function automatic logic [31:0] expect_diff(input ts_t comp, input logic [63:0] written,
                                              input bit four, output bit range);
    ts_t diff;
    diff = comp - {written, 8'h80};
    if (four) diff = {{32{diff[39]}}, diff[39:0]};
    range = out_of_range(diff);
    if (!range) return diff[31:0];
    return diff[71] ? 32'h8000_0000 : 32'h7FFF_FFFF;
  endfunction

  function automatic logic [7:0] status_of(input logic [63:0] group);
    return group[7:0];
  endfunction

  // Count clocks in which a DELAY write on the path meets a port-0 start of frame
  int delay_meets_sof = 0;
  always @(posedge i_clk) begin
    if (i_rst_n && sof && path_req.wr && path_req.addr[11:3] == REG_DELAY[11:3] &&
        |path_req.wstrb[3:0]) begin
      delay_meets_sof++;
    end
  end

  // Frame end that returns the clock which samples it
  task automatic end_frame_at(input bit ok, output longint end_cycle);
    @(negedge i_clk);
    dg_valid  = 1'b0;
    frame_end = 1'b1;
    frame_ok  = ok;
    end_cycle = cycle;
    @(negedge i_clk);
    frame_end = 1'b0;
  endtask

  // Frame at SPEED with a whole eight-byte reference write, and a DELAY byte or a step when
  // asked. DROP says that the difference must be dropped with SPEED, so the test states the
  // outcome that the speed record calls for.
  task automatic speed_frame(input bit speed, input bit drop, input string what,
                             input bit with_delay = 1'b0, input bit with_step = 1'b0,
                             input bit sof_done = 1'b0);
    logic [63:0] written;
    logic [63:0] previous;
    logic [63:0] data;
    logic [31:0] want;
    bit range;
    bit delivered;
    int jobs;
    int sent;
    int errors;
    longint end_cycle;

    $display("  %s", what);
    delivered = !drop && !with_step;
    jobs = tdiff_jobs;
    sent = tdiff_valid_count;
    errors = irq_err_count;
    host_read(REG_TIME_DIFF, previous);
    if (!sof_done) start_frame(10, speed);
    idle(45);
    written = frame_comp[71:8] + 64'($urandom_range(1, 50000));
    for (int i = 0; i < 8; i++)
      byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, written[8*i+:8], 8'h00);
    if (with_delay) byte_slot(REG_DELAY, 1'b0, 1'b1, delay_mirror[7:0], 8'h00);
    if (with_step) begin
      @(negedge i_clk);
      step = 1'b1;
    end
    idle(45);
    end_frame_at(1'b1, end_cycle);
    idle(50);
    want = expect_diff(frame_comp, written, 1'b0, range);
    host_read(REG_TIME_DIFF, data);
    check(data[63:32] == (delivered ? want : previous[63:32]), $sformatf(
          "%s: TIME_DIFF %h, expected %h", what, data[63:32], delivered ? want : previous[63:32]));
    check(tdiff_jobs == jobs + int'(delivered), $sformatf(
          "%s: %0d difference jobs, expected %0d", what, tdiff_jobs - jobs, delivered));
    check(
        tdiff_valid_count == sent + int'(delivered), $sformatf(
        "%s: %0d differences to the servo, expected %0d", what, tdiff_valid_count - sent, delivered
        ));
    host_read(REG_DG_STATUS, data);
    check(data[8:0] == {drop, 2'b00, with_step, 5'b00000}, $sformatf(
          "%s: DG_STATUS %h, expected SPEED %0d and STALE %0d", what, data[8:0], drop, with_step));
    if (drop || with_step) begin
      check(irq_err_count == errors + 1 && last_irq_err_cycle == end_cycle + 1, $sformatf(
            "%s: error interrupt in clock %0d after the frame end, expected 1",
            what,
            last_irq_err_cycle - end_cycle
            ));
    end else begin
      check(irq_err_count == errors, $sformatf("%s: no error interrupt", what));
    end
    host_write(REG_DG_STATUS, 64'h1FF, 8'h03);
  endtask

  // Test sequence
  initial begin
    logic [63:0] data;
    logic [63:0] written;
    logic [31:0] want;
    logic [63:0] old_offset;
    bit range;
    int count;

    sof = 1'b0;
    sof_gbe = 1'b0;
    dg_valid = 1'b0;
    dg_addr = '0;
    dg_read = 1'b0;
    dg_write = 1'b0;
    dg_wdata = '0;
    frame_end = 1'b0;
    frame_ok = 1'b0;
    ctrl = '0;
    step = 1'b0;
    host_req = '0;
    $display("tb_dgram: start");

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Bytes before the first start of frame
    $display("test: bytes before the first start of frame");
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, 8'h00);
    byte_slot(12'h040, 1'b1, 1'b1, 8'h12, 8'h00);
    idle(8);
    host_read(REG_DG_STATUS, data);
    check(data == 64'h0, $sformatf("no status or count before the first frame, %h", data));

    // Inserted system time, bytes in consecutive clocks and spread out
    $display("test: system time insertion");
    delay_mirror = 32'h0000_3A80;
    host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h0F);
    start_frame();
    idle(45);
    for (int i = 0; i < 8; i++)
    byte_slot(12'(REG_SYSTIME_LO + i), 1'b1, 1'b0, 8'h00, frame_comp[8*i+8+:8]);
    for (int i = 7; i >= 0; i--)
    byte_slot(12'(REG_SYSTIME_LO + i), 1'b1, 1'b0, 8'h00, frame_comp[8*i+8+:8], 41);
    idle(50);
    end_frame(1'b1);
    idle(50);
    check(tdiff_jobs == 0, "no difference without a reference write");

    // Eight-byte reference write
    $display("test: reference writes");
    for (int n = 0; n < 12; n++) begin
      bit four;
      int sent_before;
      four = (n % 3 == 1);
      ctrl.reference = (n % 4 == 3);
      start_frame($urandom_range(2, 30));
      idle(45);
      if (n < 8) written = frame_comp[71:8] + 64'($signed($urandom_range(0, 200000)) - 100000);
      else written = {$urandom(), $urandom()};
      for (int i = 0; i < (four ? 4 : 8); i++)
      byte_slot(12'(REG_SYSTIME_LO + i), 1'b1, 1'b1, written[8*i+:8], frame_comp[8*i+8+:8],
                $urandom_range(0, 42));
      if (four) written[63:32] = '0;
      idle(45);
      sent_before = tdiff_valid_count;
      end_frame(1'b1);
      idle(50);
      want = expect_diff(frame_comp, written, four, range);
      host_read(REG_TIME_DIFF, data);
      check(data[63:32] == want, $sformatf(
            "TIME_DIFF %h expected %h (four %0d)", data[63:32], want, four));
      check(tdiff_valid_count == sent_before + (ctrl.reference ? 0 : 1),
            "tdiff_valid only when not reference");
      if (!ctrl.reference) check(last_tdiff == want, "servo difference equals TIME_DIFF");
      host_read(REG_DG_STATUS, data);
      check(data[6] == range, $sformatf("RANGE bit %0d expected %0d", data[6], range));
      host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    end
    ctrl.reference = 1'b0;
    check(irq_tdiff_count == 12, $sformatf("one irq_tdiff per difference, %0d", irq_tdiff_count));

    // Partial reference write, bad frame and abort
    $display("test: partial write, bad frame, abort");
    count = tdiff_jobs;
    start_frame();
    idle(45);
    byte_slot(REG_SYSTIME_LO, 1'b0, 1'b1, 8'h11, 8'h00);
    byte_slot(12'(REG_SYSTIME_LO + 1), 1'b0, 1'b1, 8'h22, 8'h00);
    idle(45);
    end_frame(1'b1);
    idle(45);
    host_read(REG_DG_STATUS, data);
    check(data[4] == 1'b1, "PARTIAL set");
    start_frame();
    idle(45);
    for (int i = 0; i < 8; i++) byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, 8'h33, 8'h00);
    byte_slot(REG_DELAY, 1'b0, 1'b1, 8'h44, 8'h00);
    idle(45);
    end_frame(1'b0);
    idle(45);
    host_read(REG_DG_STATUS, data);
    check(data[2] == 1'b1, "BAD_FRAME set");
    host_read(REG_DELAY, data);
    check(data[31:0] == delay_mirror, "bad frame commits no delay");
    start_frame();
    idle(45);
    for (int i = 0; i < 8; i++) byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, 8'h33, 8'h00);
    byte_slot(REG_OFFSET_LO, 1'b0, 1'b1, 8'h44, 8'h00);
    idle(100);
    start_frame();
    idle(45);
    end_frame(1'b1);
    idle(45);
    host_read(REG_DG_STATUS, data);
    check(data[3] == 1'b1, "ABORT set");
    host_read(REG_OFFSET_LO, data);
    check(data == 64'h0, "aborted frame commits no offset");
    check(tdiff_jobs == count, "no difference from partial, bad or aborted frames");
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);

    // Staged offset and delay, snapshot reads, arm forwarding
    $display("test: staged writes and snapshot reads");
    old_offset = '0;
    start_frame();
    idle(45);
    written = 64'hFFFF_FFFF_FFFF_F000;
    for (int i = 0; i < 8; i++)
    byte_slot(12'(REG_OFFSET_LO + i), 1'b1, 1'b1, written[8*i+:8], old_offset[8*i+:8]);
    byte_slot(12'(REG_DELAY + 1), 1'b1, 1'b1, 8'h05, delay_mirror[15:8]);
    byte_slot(12'(REG_DELAY + 0), 1'b1, 1'b1, 8'h80, delay_mirror[7:0]);
    byte_slot(12'h110, 1'b1, 1'b0, 8'h00, other_group(9'h22) >> 0);
    byte_slot(12'h115, 1'b1, 1'b0, 8'h00, 8'(other_group(9'h22) >> 40));
    byte_slot(12'h118, 1'b1, 1'b0, 8'h00, 8'(other_group(9'h23)));
    byte_slot(12'h111, 1'b1, 1'b0, 8'h00, 8'(other_group(9'h22) >> 8));
    byte_slot(REG_RX_ARM, 1'b1, 1'b1, 8'hA7, 8'(other_group(9'h20)));
    byte_slot(12'(REG_RX_ARM + 3), 1'b0, 1'b1, 8'h3C, 8'h00);
    idle(45);
    end_frame(1'b1);
    idle(60);
    delay_mirror[15:0] = 16'h0580;
    host_read(REG_DELAY, data);
    check(data[31:0] == delay_mirror, $sformatf(
          "DELAY committed %h expected %h", data[31:0], delay_mirror));
    check(delay_out == delay_mirror, "o_delay follows DELAY");
    host_read(REG_OFFSET_LO, data);
    check(data == written, $sformatf("OFFSET committed %h", data));
    check(offset_out == written, "offset in force follows OFFSET");
    check(arm_log.size() == 2, $sformatf("two arm accesses, saw %0d", arm_log.size()));
    if (arm_log.size() == 2) begin
      check(
          arm_log[0].dg && arm_log[0].rd && arm_log[0].wstrb == 8'h01 && arm_log[0].wdata[7:0] == 8'hA7,
          "arm byte 0 forwarded with its read");
      check(
          arm_log[1].dg && !arm_log[1].rd && arm_log[1].wstrb == 8'h08 && arm_log[1].wdata[31:24] == 8'h3C,
          "arm byte 3 forwarded in its lane");
    end

    // Host offset writes, whole and partial, in force from the clock after the path
    $display("test: host offset writes");
    host_write(REG_OFFSET_LO, 64'h0000_0000_0001_0000, 8'hFF);
    host_write(REG_OFFSET_LO, 64'h1122_3344_5566_7788, 8'hA5);
    host_write(REG_OFFSET_LO, 64'h0000_0000_0003_0000, 8'hFF);
    host_write(REG_OFFSET_LO, 64'h0000_0000_0003_0000, 8'hFF);
    host_write(REG_OFFSET_LO, 64'hFFFF_FFFF_FFFF_FFFF, 8'h00);
    idle(4);
    check(offset_out == 64'h3_0000, $sformatf("offset in force %h", offset_out));
    check(offset_checks > 0, "offset in force checked");

    // Ignored writes and their count
    $display("test: ignored writes");
    start_frame();
    idle(45);
    byte_slot(REG_DG_IGNORED, 1'b1, 1'b0, 8'h00, 8'h00);
    byte_slot(REG_SYSTIME_FRAC, 1'b0, 1'b1, 8'h01, 8'h00);
    byte_slot(REG_TIME_DIFF, 1'b0, 1'b1, 8'h01, 8'h00);
    byte_slot(REG_RX_STATUS, 1'b0, 1'b1, 8'h01, 8'h00);
    idle(3);
    byte_slot(REG_DG_STATUS, 1'b1, 1'b0, 8'h00, 8'h00);
    byte_slot(12'(REG_DG_IGNORED + 1), 1'b1, 1'b0, 8'h00, 8'h00);
    byte_slot(REG_DELAY, 1'b1, 1'b0, 8'h00, delay_mirror[7:0]);
    byte_slot(REG_DG_STATUS, 1'b1, 1'b0, 8'h00, 8'h80);
    byte_slot(REG_DG_IGNORED, 1'b1, 1'b0, 8'h00, 8'h03);
    idle(45);
    end_frame(1'b1);
    idle(45);
    host_read(REG_DG_STATUS, data);
    check(data[47:32] == 16'd3 && data[7] == 1'b1, $sformatf("three ignored writes, %h", data));
    host_write(REG_DG_IGNORED, 64'h0, 8'h10);
    host_read(REG_DG_STATUS, data);
    check(data[47:32] == 16'd0, "DG_IGNORED clears on write");
    check(data[7] == 1'b1, "IGNORED stays until written with one");
    count = irq_err_count;
    host_write(REG_DG_STATUS, 64'h80, 8'h01);
    host_read(REG_DG_STATUS, data);
    check(data[7:0] == 8'h00, "DG_STATUS clears by writing one");

    // A clear of DG_IGNORED on the path in the clock of an ignored byte leaves 1,
    // and a write with every strobe of the register low leaves the count
    $display("test: DG_IGNORED clear against an ignored byte");
    start_frame();
    idle(45);
    byte_slot(REG_TIME_DIFF, 1'b0, 1'b1, 8'h01, 8'h00);
    byte_slot(REG_TIME_DIFF, 1'b0, 1'b1, 8'h01, 8'h00);
    @(negedge i_clk);
    host_req = '0;
    host_req.wr = 1'b1;
    host_req.addr = REG_DG_IGNORED[11:2];
    host_req.wstrb = 8'h30;
    host_pending = 1;
    byte_slot(REG_TIME_DIFF, 1'b0, 1'b1, 8'h01, 8'h00);
    check(clear_meets_byte == 1, $sformatf("host clear met the byte in %0d clocks", clear_meets_byte
          ));
    host_read(REG_DG_STATUS, data);
    check(data[47:32] == 16'd1, $sformatf(
          "clear in the clock of an ignored byte leaves 1, %0d", data[47:32]));
    host_write(REG_DG_IGNORED, 64'h0, 8'h00);
    host_read(REG_DG_STATUS, data);
    check(data[47:32] == 16'd1, "a write with no strobe of DG_IGNORED leaves it");
    idle(45);
    end_frame(1'b1);
    idle(50);
    host_write(REG_DG_IGNORED, 64'h0, 8'hF0);
    host_write(REG_DG_STATUS, 64'hFF, 8'h01);

    // Step during a frame drops its difference
    $display("test: step during a frame");
    count = tdiff_valid_count;
    start_frame();
    idle(45);
    written = frame_comp[71:8];
    for (int i = 0; i < 8; i++)
    byte_slot(12'(REG_SYSTIME_LO + i), 1'b1, 1'b1, written[8*i+:8], frame_comp[8*i+8+:8]);
    @(negedge i_clk);
    step = 1'b1;
    idle(45);
    end_frame(1'b1);
    idle(45);
    host_read(REG_DG_STATUS, data);
    check(data[5] == 1'b1, "STALE set");
    check(tdiff_valid_count == count, "stale difference not sent");
    check(irq_err_count > 0, "error interrupt raised");
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);

    // Step while the difference is computed
    $display("test: step during the difference job");
    count = tdiff_valid_count;
    start_frame();
    idle(45);
    for (int i = 0; i < 8; i++)
    byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, frame_comp[8*i+8+:8], 8'h00);
    idle(45);
    end_frame(1'b1);
    step = 1'b1;
    idle(45);
    host_read(REG_DG_STATUS, data);
    check(data[5] == 1'b1, "STALE set by a step during the job");
    check(tdiff_valid_count == count, "difference dropped after a step during the job");
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);

    // Step in the delivery clock, and one clock later
    $display("test: step in the clock of the difference");
    for (int late = 0; late < 2; late++) begin
      int irq_before;
      logic [63:0] diff_before;
      count = tdiff_valid_count;
      irq_before = irq_tdiff_count;
      host_read(REG_TIME_DIFF, diff_before);
      start_frame();
      idle(45);
      written = frame_comp[71:8] + 64'd3000;
      for (int i = 0; i < 8; i++)
      byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, written[8*i+:8], 8'h00);
      idle(45);
      end_frame(1'b1);
      idle(SEQ_BUDGET + late);
      step = 1'b1;
      idle(45);
      want = expect_diff(frame_comp, written, 1'b0, range);
      host_read(REG_TIME_DIFF, data);
      host_read(REG_DG_STATUS, written);
      if (late == 0) begin
        check(data[63:32] == diff_before[63:32], "difference dropped by a step in its clock");
        check(tdiff_valid_count == count && irq_tdiff_count == irq_before,
              "no difference raised in the clock of a step");
        check(written[5] == 1'b1, "STALE set by a step in the clock of the difference");
      end else begin
        check(data[63:32] == want, "difference raised before a step in the next clock");
        check(tdiff_valid_count == count + 1 && irq_tdiff_count == irq_before + 1,
              "difference raised once before a step in the next clock");
        check(written[5] == 1'b0, "no STALE for a step after the difference");
      end
      host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    end

    // The delivery clock does not depend on the sequencer's schedule
    $display("test: delivery clock against grant delay and latency");
    for (int k = 0; k < 6; k++) begin
      bit four;
      four = (k % 2 == 1);
      tdiff_grant_delay = (k < 2) ? 0 : (k < 4) ? 18 : 34;
      tdiff_latency = (k < 4) ? 3 : 2;
      count = tdiff_valid_count;
      start_frame($urandom_range(2, 30));
      idle(45);
      written = frame_comp[71:8] - 64'($urandom_range(0, 5000));
      for (int i = 0; i < (four ? 4 : 8); i++)
      byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, written[8*i+:8], 8'h00);
      if (four) written[63:32] = '0;
      idle(45);
      end_frame(1'b1);
      idle(50);
      want = expect_diff(frame_comp, written, four, range);
      host_read(REG_TIME_DIFF, data);
      check(data[63:32] == want, $sformatf(
            "difference after a grant delay of %0d, %h expected %h",
            tdiff_grant_delay,
            data[63:32],
            want
            ));
      check(tdiff_valid_count == count + 1, "difference delivered once");
    end

    // A result that misses the delivery clock is dropped with SPACING
    $display("test: result after the delivery clock");
    count = tdiff_valid_count;
    host_read(REG_TIME_DIFF, written);
    tdiff_grant_delay = 45;
    start_frame();
    idle(45);
    for (int i = 0; i < 8; i++) byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, 8'h5A, 8'h00);
    idle(45);
    end_frame(1'b1);
    idle(70);
    tdiff_grant_delay = 0;
    host_read(REG_TIME_DIFF, data);
    check(data[63:32] == written[63:32], "late result leaves TIME_DIFF");
    check(tdiff_valid_count == count, "late result not delivered");
    host_read(REG_DG_STATUS, data);
    check(data[1] == 1'b1 && data[5] == 1'b0, $sformatf("late result sets SPACING, %h", data[7:0]));
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    start_frame();
    idle(45);
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, frame_comp[15:8]);
    idle(45);
    end_frame(1'b1);
    idle(50);

    // Byte strobes in the clock of the frame end belong to the frame
    $display("test: byte strobe with the frame end");
    begin
      longint end_cycle;
      logic [31:0] new_delay;
      logic [63:0] new_offset;

      // Commits alone, for the reference clocks
      new_delay = 32'h0000_2240;
      host_read(REG_OFFSET_LO, old_offset);
      new_offset = {old_offset[63:16], 8'h12, old_offset[7:0]};
      start_frame();
      idle(45);
      byte_slot(REG_DELAY, 1'b0, 1'b1, new_delay[7:0], 8'h00);
      byte_slot(12'(REG_DELAY + 1), 1'b0, 1'b1, new_delay[15:8], 8'h00);
      byte_slot(12'(REG_OFFSET_LO + 1), 1'b0, 1'b1, new_offset[15:8], 8'h00);
      idle(45);
      end_frame_with_byte(1'b1, REG_SYSTIME_FRAC, 1'b0, 1'b0, 8'h00, 8'h00, end_cycle);
      idle(45);
      check(access_at(REG_DELAY, end_cycle) == 1, $sformatf(
            "DELAY commit alone competes at n + 1, seen at n + %0d", access_at(REG_DELAY, end_cycle)
            ));
      check(
          access_at(REG_OFFSET_LO, end_cycle) == 2, $sformatf(
          "OFFSET commit after DELAY at n + 2, seen at n + %0d", access_at(REG_OFFSET_LO, end_cycle)
          ));
      delay_mirror = new_delay;
      host_read(REG_DELAY, data);
      check(data[31:0] == new_delay, $sformatf("DELAY %h expected %h", data[31:0], new_delay));
      host_read(REG_OFFSET_LO, data);
      check(data == new_offset, $sformatf("OFFSET %h expected %h", data, new_offset));

      // An arm byte with the frame end goes first, and both commits move a clock later
      new_delay  = 32'h0000_3150;
      new_offset = {new_offset[63:16], 8'h34, new_offset[7:0]};
      start_frame();
      idle(45);
      byte_slot(REG_DELAY, 1'b0, 1'b1, new_delay[7:0], 8'h00);
      byte_slot(12'(REG_DELAY + 1), 1'b0, 1'b1, new_delay[15:8], 8'h00);
      byte_slot(12'(REG_OFFSET_LO + 1), 1'b0, 1'b1, new_offset[15:8], 8'h00);
      idle(45);
      arm_log.delete();
      end_frame_with_byte(1'b1, REG_RX_ARM, 1'b0, 1'b1, 8'h05, 8'h00, end_cycle);
      idle(45);
      check(
          access_at(REG_RX_ARM, end_cycle) == 1, $sformatf(
          "arm byte with the frame end at n + 1, seen at n + %0d", access_at(REG_RX_ARM, end_cycle)
          ));
      check(
          access_at(REG_DELAY, end_cycle) == 2, $sformatf(
          "DELAY commit behind the byte at n + 2, seen at n + %0d", access_at(REG_DELAY, end_cycle)
          ));
      check(access_at(REG_OFFSET_LO, end_cycle) == 3, $sformatf(
            "OFFSET commit behind the byte at n + 3, seen at n + %0d",
            access_at(
                REG_OFFSET_LO, end_cycle
            )
            ));
      check(arm_log.size() == 1, "arm byte with the frame end forwarded");
      delay_mirror = new_delay;
      host_read(REG_DELAY, data);
      check(data[31:0] == new_delay, $sformatf("DELAY %h expected %h", data[31:0], new_delay));
      host_read(REG_OFFSET_LO, data);
      check(data == new_offset, $sformatf("OFFSET %h expected %h", data, new_offset));

      // A group read with the frame end and an OFFSET commit alone
      new_offset = {new_offset[63:8], 8'h56};
      start_frame();
      idle(45);
      byte_slot(REG_OFFSET_LO, 1'b0, 1'b1, new_offset[7:0], 8'h00);
      idle(45);
      end_frame_with_byte(1'b1, 12'h112, 1'b1, 1'b0, 8'h00, 8'(other_group(9'h22) >> 16),
                          end_cycle);
      idle(45);
      check(access_at(12'h110, end_cycle) == 1, "group read with the frame end at n + 1");
      check(access_at(REG_OFFSET_LO, end_cycle) == 2, $sformatf(
            "OFFSET commit behind the read at n + 2, seen at n + %0d",
            access_at(
                REG_OFFSET_LO, end_cycle
            )
            ));
      host_read(REG_OFFSET_LO, data);
      check(data == new_offset, $sformatf("OFFSET %h expected %h", data, new_offset));

      // Staged bytes in the clock of the frame end are committed
      new_delay  = 32'h0000_31A7;
      new_offset = {new_offset[63:16], 8'h22, 8'h57};
      start_frame();
      idle(45);
      byte_slot(12'(REG_OFFSET_LO + 1), 1'b0, 1'b1, new_offset[15:8], 8'h00);
      idle(45);
      end_frame_with_byte(1'b1, REG_OFFSET_LO, 1'b0, 1'b1, new_offset[7:0], 8'h00, end_cycle);
      idle(45);
      host_read(REG_OFFSET_LO, data);
      check(data == new_offset, $sformatf(
            "OFFSET byte with the frame end, %h expected %h", data, new_offset));
      start_frame();
      idle(45);
      end_frame_with_byte(1'b1, REG_DELAY, 1'b0, 1'b1, new_delay[7:0], 8'h00, end_cycle);
      idle(45);
      check(access_at(REG_DELAY, end_cycle) == 1, "lone DELAY byte with the frame end commits");
      delay_mirror = new_delay;
      host_read(REG_DELAY, data);
      check(data[31:0] == new_delay, $sformatf(
            "DELAY byte with the frame end, %h expected %h", data[31:0], new_delay));

      // The last byte of a reference write comes with the frame end
      for (int four = 0; four < 2; four++) begin
        count = tdiff_valid_count;
        start_frame();
        idle(45);
        written = frame_comp[71:8] + 64'd1000;
        for (int i = 0; i < (four ? 3 : 7); i++)
        byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, written[8*i+:8], 8'h00);
        end_frame_with_byte(1'b1, 12'(REG_SYSTIME_LO + (four ? 3 : 7)), 1'b1, 1'b1,
                            written[8*(four?3 : 7)+:8], frame_comp[8*(four?3 : 7)+8+:8], end_cycle);
        if (four) written[63:32] = '0;
        idle(45);
        want = expect_diff(frame_comp, written, four, range);
        host_read(REG_TIME_DIFF, data);
        check(data[63:32] == want, $sformatf(
              "difference with the last byte at the frame end %h expected %h (four %0d)",
              data[63:32],
              want,
              four
              ));
        check(tdiff_valid_count == count + 1,
              "difference with the last byte at the frame end sent");
      end

      // None of this is an error
      host_read(REG_DG_STATUS, data);
      check(data[7:0] == 8'h00, $sformatf(
            "no status bit for a byte with the frame end, %h", data[7:0]));
    end

    // Reset in mid-frame, then a byte in the first clock after it
    $display("test: reset in mid-frame");
    start_frame();
    idle(45);
    byte_slot(REG_OFFSET_LO, 1'b0, 1'b1, 8'h77, 8'h00);
    @(negedge i_clk);
    i_rst_n = 1'b0;
    exp_data.delete();
    exp_due.delete();
    idle(3);
    i_rst_n = 1'b1;
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, 8'h00);
    host_read(REG_OFFSET_LO, data);
    check(data == 64'h0, "OFFSET zero after reset");
    check(offset_out == 64'h0, "offset in force zero after reset");
    host_read(REG_DG_STATUS, data);
    check(data == 64'h0, "status zero after reset");
    start_frame();
    idle(45);
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, frame_comp[15:8]);
    idle(45);
    end_frame(1'b1);
    idle(20);

    // A bad frame may end early, and only a good end is held to the spacing
    $display("test: early bad frame end");
    idle(30);
    start_frame();
    idle(10);
    end_frame(1'b0);
    idle(50);
    host_read(REG_DG_STATUS, data);
    check(data[8:0] == 9'h004, $sformatf("early bad end sets BAD_FRAME alone, %h", data[8:0]));
    host_write(REG_DG_STATUS, 64'h1FF, 8'h03);

    // Speed of DELAY against the speed of the frame, from the reset above on
    $display("test: DELAY speed record (GBE_EN %0d)", GBE_EN);
    speed_frame(1'b1, 1'b0, "no drop before the first DELAY write");
    host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h00);
    host_write(REG_TIME_DIFF, {delay_mirror, 32'h0}, 8'hF0);
    speed_frame(1'b0, 1'b0, "writes without a DELAY byte strobe record nothing");
    host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h01);
    speed_frame(1'b1, GBE_EN, "1 Gb/s frame against DELAY written by the host at 100 Mb/s");
    speed_frame(1'b0, 1'b0, "100 Mb/s frame against DELAY written by the host at 100 Mb/s");
    speed_frame(1'b1, GBE_EN, "DELAY committed in a 1 Gb/s frame counts only after it", 1'b1);
    speed_frame(1'b1, 1'b0, "1 Gb/s frame against DELAY committed at 1 Gb/s");
    speed_frame(1'b0, GBE_EN, "100 Mb/s frame against DELAY committed at 1 Gb/s");

    // A DELAY write in the clock of a 1 Gb/s start of frame takes the 100 Mb/s before it
    @(negedge i_clk);
    host_req = '0;
    host_req.wr = 1'b1;
    host_req.addr = REG_DELAY[11:2];
    host_req.wdata = {32'h0, delay_mirror};
    host_req.wstrb = 8'h0F;
    host_pending = 1;
    start_frame(10, 1'b1);
    check(delay_meets_sof == 1, $sformatf(
          "DELAY write met the start of frame in %0d clocks", delay_meets_sof));
    speed_frame(1'b1, GBE_EN, "1 Gb/s frame opened in the clock of the DELAY write", 1'b0, 1'b0,
                1'b1);
    speed_frame(1'b0, 1'b0, "100 Mb/s frame against that DELAY write");
    speed_frame(1'b1, GBE_EN, "speed drop with a step in the frame", 1'b0, 1'b1);

    // Only a whole reference write at a good frame end is compared
    $display("  partial reference write and bad end at the other speed");
    start_frame(10, 1'b1);
    idle(45);
    byte_slot(REG_SYSTIME_LO, 1'b0, 1'b1, 8'h11, 8'h00);
    idle(45);
    end_frame(1'b1);
    idle(50);
    host_read(REG_DG_STATUS, data);
    check(data[8:0] == 9'h010, $sformatf(
          "partial write at the other speed sets PARTIAL alone, %h", data[8:0]));
    host_write(REG_DG_STATUS, 64'h1FF, 8'h03);
    count = tdiff_jobs;
    start_frame(10, 1'b1);
    idle(45);
    for (int i = 0; i < 8; i++) byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, 8'h33, 8'h00);
    idle(45);
    end_frame(1'b0);
    idle(50);
    host_read(REG_DG_STATUS, data);
    check(data[8:0] == 9'h004, $sformatf(
          "bad end at the other speed sets BAD_FRAME alone, %h", data[8:0]));
    check(tdiff_jobs == count, "no difference from a bad end at the other speed");
    host_write(REG_DG_STATUS, 64'h1FF, 8'h03);
    idle(20);

`ifdef ODC_SPACING_ERRORS
    // Spacing violations
    $display("test: byte-interface spacing");
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    start_frame(60);
    idle(5);
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, 8'h00);
    idle(45);
    end_frame(1'b1);
    idle(20);
    host_read(REG_DG_STATUS, data);
    check(data[1] == 1'b1 && data[0] == 1'b1, $sformatf(
          "early byte sets SPACING and NOT_READY, %h", data[7:0]));
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    idle(40);
    start_frame();
    idle(10);
    end_frame(1'b1);
    host_read(REG_DG_STATUS, data);
    check(data[2:1] == 2'b01, $sformatf("early good frame end sets SPACING, %h", data[8:0]));
    idle(50);
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    start_frame();
    idle(45);
    end_frame(1'b1);
    idle(10);
    start_frame();
    idle(45);
    end_frame(1'b1);
    idle(50);
    host_read(REG_DG_STATUS, data);
    check(data[1] == 1'b1, "early start of frame sets SPACING");
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    start_frame(30);
    idle(5);
    start_frame(30);
    idle(50);
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, 8'h00);
    idle(45);
    end_frame(1'b1);
    idle(10);
    host_read(REG_DG_STATUS, data);
    check(data[1:0] == 2'b11, "start of frame during the frame job leaves the frame without time");

    // A start of frame before the delivery clock drops the waiting difference
    host_write(REG_DG_STATUS, 64'hFF, 8'h0F);
    idle(50);
    count = tdiff_valid_count;
    start_frame();
    idle(45);
    for (int i = 0; i < 8; i++)
    byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, frame_comp[8*i+8+:8], 8'h00);
    idle(45);
    end_frame(1'b1);
    idle(20);
    start_frame();
    idle(60);
    end_frame(1'b1);
    idle(50);
    host_read(REG_DG_STATUS, data);
    check(data[1] == 1'b1, "early start of frame sets SPACING");
    check(tdiff_valid_count == count, "early start of frame drops the waiting difference");
`endif

    idle(10);
    check(exp_data.size() == 0, "every read returned");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dgram failed");
    $finish;
  end

endmodule
