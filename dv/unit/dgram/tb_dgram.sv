// Time-datagram engine unit testbench

module tb_dgram #(
    parameter bit GBE_EN  = 1'b1,
    parameter bit RING_EN = 1'b1,
    parameter bit PTP_EN  = 1'b1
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
  logic             frame_circ;
  logic      [ 3:0] rev_active;
  logic      [ 3:0] port_speed;
  logic             stale_event;
  logic             arm_start;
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
  logic             pair_dg;
  pair_arm_t        pair_arm;

  odc_dgram #(
      .GBE_EN (GBE_EN),
      .RING_EN(RING_EN),
      .PTP_EN (PTP_EN)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sof          (sof),
      .i_sof_gbe      (sof_gbe),
      .i_dg_valid     (dg_valid),
      .i_dg_addr      (dg_addr),
      .i_dg_read      (dg_read),
      .i_dg_write     (dg_write),
      .i_dg_wdata     (dg_wdata),
      .o_dg_rdata     (dg_rdata),
      .o_dg_rvalid    (dg_rvalid),
      .i_dg_frame_end (frame_end),
      .i_dg_frame_ok  (frame_ok),
      .i_dg_frame_circ(frame_circ),
      .i_rev          (rev_active),
      .i_port_speed   (port_speed),
      .i_stale_event  (stale_event),
      .i_arm_start    (arm_start),
      .i_ctrl         (ctrl),
      .i_step         (step),
      .i_reg_req      (path_req),
      .o_reg_rsp      (unit_rsp),
      .o_dg_req       (dg_req),
      .i_dg_rdata     (path_rdata),
      .o_seq_req      (seq_req),
      .i_seq_gnt      (seq_gnt),
      .o_seq_opnd     (seq_opnd),
      .i_seq_res      (seq_res),
      .o_delay        (delay_out),
      .o_offset       (offset_out),
      .o_tdiff_valid  (tdiff_valid),
      .o_tdiff        (tdiff),
      .o_irq_tdiff    (irq_tdiff),
      .o_irq_err      (irq_err),
      .i_pair_dg      (pair_dg),
      .o_pair_arm     (pair_arm)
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

  // Register path: datagram first, then the host, one access per clock. An idle
  // path reads DG_STATUS, which has no side effect, so that the ring model can
  // check it in that clock.
  reg_req_t        host_req;
  bit              host_pending = 0;
  logic     [63:0] host_rdata;
  reg_req_t        arm_log          [$];
  bit              probe = 0;
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_req   <= '0;
      path_rdata <= '0;
      probe      <= 1'b0;
    end else begin
      probe <= 1'b0;
      if (dg_req.rd || dg_req.wr) begin
        path_req <= dg_req;
        path_req.dg <= 1'b1;
      end else if (host_pending) begin
        path_req <= host_req;
        host_pending = 0;
      end else begin
        path_req <= '0;
        path_req.rd <= 1'b1;
        path_req.addr <= REG_DG_STATUS[11:2];
        probe <= 1'b1;
      end
      // The path keeps the last datagram read for the engine, as the host interface does
      if (path_req.rd && path_req.dg) begin
        path_rdata <= unit_rsp.hit ? unit_rsp.rdata : other_group(path_req.addr[11:3]);
      end
      if (path_req.rd && !path_req.dg && !probe) begin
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
  // Circulating mark given with the frame ends, random in every other clock
  bit circ_mark = 1'b0;

  task automatic idle(input int n);
    repeat (n) begin
      @(negedge i_clk);
      sof = 1'b0;
      sof_gbe = 1'($urandom());
      dg_valid = 1'b0;
      frame_end = 1'b0;
      frame_circ = 1'($urandom());
      step = 1'b0;
      stale_event = 1'b0;
      arm_start = 1'b0;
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
    dg_valid   = 1'b0;
    frame_end  = 1'b1;
    frame_circ = circ_mark;
    frame_ok   = ok;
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
    frame_circ = circ_mark;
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

  // Number of logged accesses in clock FROM or later
  function automatic int accesses_since(input longint from);
    int count = 0;
    for (int i = 0; i < access_log.size(); i++) begin
      if (access_cycle[i] >= from) count++;
    end
    return count;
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

  // Ring model, written from the specification's sections on the datagram engine
  // and cable redundancy. It follows the frame context, the reference write, the
  // speed records, the stale flag with its clearing rule and the sticky bits
  // SPEED, CIRC and OLD_DELAY, and compares DG_STATUS in every clock that the
  // path spends on a probe.
  bit            m_open = 0;
  longint        m_open_sof;
  bit            m_open_speed;
  logic   [ 7:0] m_ref_mask;
  longint        m_commit_sof = -1;
  bit            m_written = 0;
  bit            m_stale = 0;
  bit            m_record_valid = 0;
  bit            m_record0;
  logic   [ 3:1] m_record_ports;
  bit            m_last_speed = 0;
  longint        m_last_event = -1;
  longint        m_arms             [$];
  logic   [10:8] m_bits = '0;
  int            m_probes = 0;
  int            m_stale_probes = 0;

  // Drops and clears the model saw, for the tests to state their outcome
  int            m_drops = 0;
  logic   [10:8] m_drop_bits;
  longint        m_drop_cycle = -1;
  int            m_clears = 0;
  int            m_kept = 0;
  int            m_irq_due = 0;

  function automatic bit m_armed_before(input longint sof_clock);
    foreach (m_arms[i]) if (m_arms[i] > m_last_event && m_arms[i] < sof_clock) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    bit delay_path;
    bit commit;
    bit clear;
    bit complete;
    bit dropped;
    logic [7:0] mask_end;
    logic [10:8] set;
    logic [10:8] built;

    built = {RING_EN, RING_EN, GBE_EN};
    if (!i_rst_n) begin
      m_open = 0;
      m_commit_sof = -1;
      m_written = 0;
      m_stale = 0;
      m_record_valid = 0;
      m_last_speed = 0;
      m_last_event = -1;
      m_arms.delete();
      m_bits = '0;
    end else begin
      // Compare the clock's DG_STATUS
      if (probe) begin
        m_probes++;
        if (m_stale) m_stale_probes++;
        if (unit_rsp.rdata[16] !== (RING_EN && m_stale) || unit_rsp.rdata[10:8] !== (m_bits & built))
          check(1'b0, $sformatf(
                "clock %0d: DG_STATUS DELAY_STALE %b bits [10:8] %b, model %b %b",
                cycle,
                unit_rsp.rdata[16],
                unit_rsp.rdata[10:8],
                RING_EN && m_stale,
                m_bits & built
                ));
      end
      if (m_irq_due > 0 && !irq_err) check(1'b0, $sformatf("clock %0d: no error interrupt", cycle));
      m_irq_due = 0;

      // Events and arms come one clock after their own clock
      if (stale_event) m_last_event = cycle - 1;
      if (arm_start) m_arms.push_back(cycle - 1);

      // DELAY on the path
      delay_path = path_req.wr && path_req.addr[11:3] == REG_DELAY[11:3] && |path_req.wstrb[3:0];
      commit = delay_path && path_req.dg;
      clear = delay_path && (!path_req.dg || m_armed_before(m_commit_sof));
      if (commit) begin
        if (clear) m_clears++;
        else m_kept++;
      end

      // Good frame end with a whole reference write, a byte of the same clock included
      set = '0;
      if (m_open && dg_valid && dg_write && dg_addr[11:3] == REG_SYSTIME_LO[11:3])
        mask_end = m_ref_mask | (8'h01 << dg_addr[2:0]);
      else mask_end = m_ref_mask;
      complete = mask_end == 8'h0F || mask_end == 8'hFF;
      if (frame_end && frame_ok && m_open && !sof) begin
        m_commit_sof = m_open_sof;
        if (complete) begin
          set[9] = frame_circ != |rev_active[3:1];
          set[10] = m_stale;
          set[8]  = m_record_valid &&
              (m_record0 != m_open_speed ||
               (RING_EN && |(rev_active[3:1] & (port_speed[3:1] ^ m_record_ports))));
          set = set & built;
          if (set != '0) begin
            m_drops++;
            m_drop_bits = set;
            m_drop_cycle = cycle;
            m_irq_due = 1;
          end
        end
      end
      if (frame_end && m_open && !sof) m_open = 0;
      if (m_open && dg_valid && dg_write && dg_addr[11:3] == REG_SYSTIME_LO[11:3])
        m_ref_mask[dg_addr[2:0]] = 1'b1;

      // Sticky bits: a host write of one clears, a set in the same clock wins
      if (path_req.wr && !path_req.dg && path_req.addr[11:3] == REG_DG_STATUS[11:3] &&
          path_req.wstrb[1])
        m_bits = m_bits & ~path_req.wdata[10:8];
      m_bits  = m_bits | set;

      // Stale flag, events counted from the clock before the first DELAY write
      m_stale = (m_stale && !clear) || (stale_event && (m_written || delay_path));
      if (delay_path) begin
        m_written = 1;
        if (GBE_EN) begin
          m_record_valid = 1;
          m_record0 = m_last_speed;
          m_record_ports = port_speed[3:1];
        end
      end

      // Port-0 start of frame opens a frame
      if (sof) begin
        m_open = 1;
        m_open_sof = cycle;
        m_open_speed = sof_gbe;
        m_ref_mask = '0;
        m_last_speed = sof_gbe;
      end
    end
  end

  // Frame end that returns the clock which samples it
  task automatic end_frame_at(input bit ok, output longint end_cycle);
    @(negedge i_clk);
    dg_valid   = 1'b0;
    frame_end  = 1'b1;
    frame_circ = circ_mark;
    frame_ok   = ok;
    end_cycle  = cycle;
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

  // Reset with nothing in flight, for a clean start of the ring tests
  task automatic quiet_reset();
    @(negedge i_clk);
    i_rst_n = 1'b0;
    exp_data.delete();
    exp_due.delete();
    idle(3);
    rev_active = '0;
    port_speed = '0;
    circ_mark = 1'b0;
    delay_mirror = '0;
    i_rst_n = 1'b1;
    idle(2);
  endtask

  // One-clock pulses of the port-latch signals, in the clock after their own
  task automatic pulse(input bit event_in, input bit arm_in, input bit sof_in = 1'b0);
    @(negedge i_clk);
    dg_valid = 1'b0;
    frame_end = 1'b0;
    stale_event = event_in;
    arm_start = arm_in;
    if (sof_in) begin
      sof = 1'b1;
      sof_gbe = 1'b0;
      frame_t0 = {$urandom(), $urandom(), 8'($urandom())};
      frame_comp = frame_t0 - {40'b0, delay_mirror};
      push_result(JOB_FRAME, 0, 1'b0, frame_t0, 2'b00, cycle + 10);
      push_result(JOB_FRAME, 1, 1'b0, frame_comp, 2'b00, cycle + 11);
      push_result(JOB_FRAME, 2, 1'b1, frame_t0 - 72'h1234, 2'b00, cycle + 12);
    end
    @(negedge i_clk);
    sof = 1'b0;
    stale_event = 1'b0;
    arm_start = 1'b0;
  endtask

  // DELAY_STALE as the host reads it, against the specification's outcome and the model
  task automatic expect_stale(input bit want, input string what);
    logic [63:0] data;
    host_read(REG_DG_STATUS, data);
    check(data[16] == (RING_EN && want), $sformatf(
          "%s: DELAY_STALE %0d, expected %0d", what, data[16], RING_EN && want));
    check(m_stale == want, $sformatf("%s: model flag %0d, expected %0d", what, m_stale, want));
  endtask

  // Host write of DELAY with a stale event that arrives in clock w + ARRIVAL of the
  // write's path clock w
  task automatic host_delay_with_event(input int arrival);
    longint path_clock;
    @(negedge i_clk);
    host_req = '0;
    host_req.wr = 1'b1;
    host_req.addr = REG_DELAY[11:2];
    host_req.wdata = {32'h0, delay_mirror};
    host_req.wstrb = 8'h0F;
    host_pending = 1;
    path_clock = cycle + 1;
    stale_event = arrival == -1;
    @(negedge i_clk);
    stale_event = arrival == 0;
    check(path_req.wr && !path_req.dg && path_req.addr == REG_DELAY[11:2] && cycle == path_clock,
          "host DELAY write on the path in the planned clock");
    @(negedge i_clk);
    stale_event = arrival == 1;
    @(negedge i_clk);
    stale_event = 1'b0;
  endtask

  // Frame with a whole reference write and, when asked, a new DELAY. The model decides
  // the drop, and TIME_DIFF, the job count and the servo output must follow it.
  task automatic ring_frame(input string what, input bit mark, input bit with_delay,
                            input logic [31:0] new_delay, output longint end_cycle,
                            input bit sof_done = 1'b0, input int end_gap = 45);
    logic [63:0] written;
    logic [63:0] previous;
    logic [63:0] data;
    logic [31:0] want;
    bit range;
    bit delivered;
    int jobs;
    int sent;

    $display("  %s", what);
    jobs = tdiff_jobs;
    sent = tdiff_valid_count;
    host_read(REG_TIME_DIFF, previous);
    if (!sof_done) start_frame();
    idle(45);
    written = frame_comp[71:8] + 64'($urandom_range(1, 50000));
    for (int i = 0; i < 8; i++)
      byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, written[8*i+:8], 8'h00);
    if (with_delay) begin
      for (int i = 0; i < 4; i++)
      byte_slot(12'(REG_DELAY + i), 1'b0, 1'b1, new_delay[8*i+:8], 8'h00);
    end
    idle(end_gap);
    circ_mark = mark;
    end_frame_at(1'b1, end_cycle);
    idle(50);
    delivered = m_drop_cycle != end_cycle;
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
    if (with_delay) begin
      delay_mirror = new_delay;
      host_read(REG_DELAY, data);
      check(data[31:0] == new_delay, $sformatf(
            "%s: DELAY %h, expected %h", what, data[31:0], new_delay));
    end
  endtask

  // Drop bits of the last frame end, as the model decided them
  function automatic bit dropped_with(input longint end_cycle, input logic [10:8] bits);
    logic [10:8] built;
    built = {RING_EN, RING_EN, GBE_EN};
    if ((bits & built) == '0) return m_drop_cycle != end_cycle;
    return m_drop_cycle == end_cycle && m_drop_bits == (bits & built);
  endfunction

  // Clock of the first logged RING access at or after FROM, with the strobes and data of
  // its 8-byte group
  function automatic longint ring_access(input longint from, output logic [7:0] strobes,
                                         output logic [63:0] data);
    for (int i = 0; i < access_log.size(); i++) begin
      if (access_cycle[i] >= from && access_log[i].addr == REG_RING[11:2]) begin
        strobes = access_log[i].wstrb;
        data = access_log[i].wdata;
        return access_cycle[i] - from;
      end
    end
    strobes = '0;
    data = '0;
    return -1;
  endfunction

  // Staged DELAY, OFFSET and RING bytes of a good frame end, followed by a port-0
  // start of frame one or two clocks later. That start of frame breaks the spacing,
  // which sets SPACING, and is no abort, so every commit of the frame end still
  // writes the bytes that the frame staged.
  task automatic commit_after_early_sof();
    logic   [63:0] data;
    logic   [ 7:0] strobes;
    logic   [63:0] ring_data;
    logic   [ 7:0] delay_byte;
    logic   [ 7:0] offset_byte;
    logic   [ 7:0] ring_byte;
    logic   [ 2:0] ring_lane;
    longint        end_cycle;

    ring_lane = REG_RING[2:0];
    for (int gap = 1; gap <= 2; gap++) begin
      $display("test: commits of a good frame end with a port-0 start of frame at F + %0d", gap);
      host_write(REG_DELAY, 64'h0000_0000_0000_1111, 8'h0F);
      host_write(REG_OFFSET_LO, 64'h0, 8'hFF);
      host_write(REG_DG_STATUS, 64'h7FF, 8'h03);
      delay_byte  = 8'(8'h20 + gap);
      offset_byte = 8'(8'h30 + gap);
      ring_byte   = (gap == 1) ? 8'h0E : 8'h06;
      start_frame();
      idle(45);
      byte_slot(REG_DELAY, 1'b0, 1'b1, delay_byte, 8'h00);
      byte_slot(REG_OFFSET_LO, 1'b0, 1'b1, offset_byte, 8'h00);
      byte_slot(REG_RING, 1'b0, 1'b1, ring_byte, 8'h00);
      idle(45);

      // Frame end sampled at edge F, the next port-0 start of frame at edge F + gap
      @(negedge i_clk);
      frame_end  = 1'b1;
      frame_ok   = 1'b1;
      frame_circ = 1'b0;
      end_cycle  = cycle;
      @(negedge i_clk);
      frame_end = 1'b0;
      if (gap > 1) @(negedge i_clk);
      sof = 1'b1;
      sof_gbe = 1'b0;
      frame_t0 = {$urandom(), $urandom(), 8'($urandom())};
      frame_comp = frame_t0 - {40'b0, delay_mirror};
      push_result(JOB_FRAME, 0, 1'b0, frame_t0, 2'b00, cycle + 10);
      push_result(JOB_FRAME, 1, 1'b0, frame_comp, 2'b00, cycle + 11);
      push_result(JOB_FRAME, 2, 1'b1, frame_t0 - 72'h1234, 2'b00, cycle + 12);
      @(negedge i_clk);
      sof = 1'b0;
      idle(45);
      end_frame(1'b1);
      idle(45);

      // DELAY competes in F + 1, OFFSET in F + 2 and RING in F + 3, each with its bytes
      check(access_at(REG_DELAY, end_cycle) == 1, $sformatf(
            "F + %0d: DELAY commit competes at F + %0d, expected F + 1",
            gap,
            access_at(
                REG_DELAY, end_cycle
            )
            ));
      check(access_at(REG_OFFSET_LO, end_cycle) == 2, $sformatf(
            "F + %0d: OFFSET commit competes at F + %0d, expected F + 2",
            gap,
            access_at(
                REG_OFFSET_LO, end_cycle
            )
            ));
      if (RING_EN) begin
        check(ring_access(end_cycle, strobes, ring_data) == 3, $sformatf(
              "F + %0d: RING commit competes at F + %0d, expected F + 3",
              gap,
              ring_access(
                  end_cycle, strobes, ring_data
              )
              ));
        check(strobes == (8'h01 << ring_lane) && ring_data[8*ring_lane+:8] == ring_byte, $sformatf(
              "F + %0d: RING commit strobes %b byte %h, expected %b and %h",
              gap,
              strobes,
              ring_data[8*ring_lane+:8],
              8'h01 << ring_lane,
              ring_byte
              ));
      end
      host_read(REG_DELAY, data);
      check(data[31:0] == {24'h0000_11, delay_byte}, $sformatf(
            "F + %0d: DELAY %h, expected %h", gap, data[31:0], {24'h0000_11, delay_byte}));
      host_read(REG_OFFSET_LO, data);
      check(data == {56'h0, offset_byte}, $sformatf(
            "F + %0d: OFFSET %h, expected %h", gap, data, {56'h0, offset_byte}));
      host_read(REG_DG_STATUS, data);
      check(data[1], $sformatf("F + %0d: SPACING set, DG_STATUS %h", gap, data[10:0]));
    end
  endtask

  // Drive the byte interface for one clock at the next falling edge
  task automatic drive_clock(input bit sof_in, input bit end_in, input bit valid,
                             input logic [11:0] addr, input bit rd, input bit wr,
                             input logic [7:0] wdata);
    @(negedge i_clk);
    sof = sof_in;
    sof_gbe = 1'b0;
    frame_end = end_in;
    frame_ok = 1'b1;
    frame_circ = 1'b0;
    dg_valid = valid;
    dg_addr = addr;
    dg_read = rd;
    dg_write = wr;
    dg_wdata = wdata;
    if (valid && rd) begin
      exp_data.push_back(other_group(addr[11:3])[8*addr[2:0]+:8]);
      exp_due.push_back(cycle + DG_RD_LATENCY);
    end
    if (sof_in) begin
      frame_t0 = {$urandom(), $urandom(), 8'($urandom())};
      frame_comp = frame_t0 - {40'b0, delay_mirror};
      push_result(JOB_FRAME, 0, 1'b0, frame_t0, 2'b00, cycle + 10);
      push_result(JOB_FRAME, 1, 1'b0, frame_comp, 2'b00, cycle + 11);
      push_result(JOB_FRAME, 2, 1'b1, frame_t0 - 72'h1234, 2'b00, cycle + 12);
    end
  endtask

  // Logged access to ADDR's word in clock AT exactly, with its strobes and data
  function automatic bit access_in(input logic [11:0] addr, input longint at,
                                   output logic [7:0] strobes, output logic [63:0] data);
    for (int i = 0; i < access_log.size(); i++) begin
      if (access_cycle[i] == at && access_log[i].addr == addr[11:2]) begin
        strobes = access_log[i].wstrb;
        data = access_log[i].wdata;
        return 1'b1;
      end
    end
    strobes = '0;
    data = '0;
    return 1'b0;
  endfunction

  // A frame A ends good at edge F with a group read in the same clock and DELAY, OFFSET
  // and RING staged. Frame B opens at F + 1, reads another group at F + 2 and writes
  // OFFSET at F + 3, RING at F + 4, DELAY at F + 5 and RING again at F + 6. The read
  // takes the path first, so OFFSET of frame A competes at F + 4 and RING at F + 5. B's
  // OFFSET byte and first RING byte come before those commits and are dropped, and its
  // DELAY byte and second RING byte are staged and committed at B's own frame end.
  task automatic commit_wait_new_frame();
    logic   [63:0] data;
    logic   [ 7:0] strobes;
    logic   [63:0] wdata;
    logic   [ 2:0] ring_lane;
    longint        end_cycle;
    longint        end_b;
    bit            seen;

    $display("test: bytes of a new frame while the commits of the previous one wait");
    ring_lane = REG_RING[2:0];
    host_write(REG_DELAY, 64'h0000_0000_4433_2211, 8'h0F);
    host_write(REG_OFFSET_LO, 64'h0, 8'hFF);
    host_write(REG_DG_STATUS, 64'h7FF, 8'h03);
    start_frame();
    idle(45);
    byte_slot(REG_DELAY, 1'b0, 1'b1, 8'h41, 8'h00);
    byte_slot(REG_OFFSET_LO, 1'b0, 1'b1, 8'h51, 8'h00);
    byte_slot(REG_RING, 1'b0, 1'b1, 8'h0A, 8'h00);
    idle(45);

    drive_clock(1'b0, 1'b1, 1'b1, 12'h0F0, 1'b1, 1'b0, 8'h00);
    end_cycle = cycle;
    drive_clock(1'b1, 1'b0, 1'b0, 12'h000, 1'b0, 1'b0, 8'h00);
    drive_clock(1'b0, 1'b0, 1'b1, 12'h0E9, 1'b1, 1'b0, 8'h00);
    drive_clock(1'b0, 1'b0, 1'b1, 12'(REG_OFFSET_LO + 1), 1'b0, 1'b1, 8'h77);
    drive_clock(1'b0, 1'b0, 1'b1, REG_RING, 1'b0, 1'b1, 8'h04);
    drive_clock(1'b0, 1'b0, 1'b1, 12'(REG_DELAY + 1), 1'b0, 1'b1, 8'h66);
    drive_clock(1'b0, 1'b0, 1'b1, REG_RING, 1'b0, 1'b1, 8'h02);
    drive_clock(1'b0, 1'b0, 1'b0, 12'h000, 1'b0, 1'b0, 8'h00);
    idle(45);
    end_frame_at(1'b1, end_b);
    idle(45);

    // Accesses of frame A's end, each in its clock with its own bytes
    check(access_at(12'h0F0, end_cycle) == 1, $sformatf(
          "read of the frame-end byte competes at F + %0d, expected F + 1",
          access_at(12'h0F0, end_cycle)));
    seen = access_in(REG_DELAY, end_cycle + 2, strobes, wdata);
    check(seen && strobes == 8'h01 && wdata[7:0] == 8'h41, $sformatf(
          "DELAY commit at F + 2: seen %0d strobes %b byte %h, expected 00000001 and 41",
          seen, strobes, wdata[7:0]));
    check(access_at(12'h0E9, end_cycle) == 3, $sformatf(
          "read of frame B competes at F + %0d, expected F + 3", access_at(12'h0E9, end_cycle)));
    seen = access_in(REG_OFFSET_LO, end_cycle + 4, strobes, wdata);
    check(seen && strobes == 8'h01 && wdata[7:0] == 8'h51, $sformatf(
          "OFFSET commit at F + 4: seen %0d strobes %b byte %h, expected 00000001 and 51",
          seen, strobes, wdata[7:0]));
    if (RING_EN) begin
      seen = access_in(REG_RING, end_cycle + 5, strobes, wdata);
      check(seen && strobes == (8'h01 << ring_lane) && wdata[8*ring_lane+:8] == 8'h0A,
            $sformatf("RING commit at F + 5: seen %0d strobes %b byte %h, expected %b and 0a",
                      seen, strobes, wdata[8*ring_lane+:8], 8'h01 << ring_lane));
    end

    // Frame B commits DELAY and RING with the bytes it staged, and no OFFSET
    seen = access_in(REG_DELAY, end_b + 1, strobes, wdata);
    check(seen && strobes == 8'h02 && wdata[15:8] == 8'h66, $sformatf(
          "frame B DELAY commit at F + 1: seen %0d strobes %b byte %h, expected 00000010 and 66",
          seen, strobes, wdata[15:8]));
    check(access_at(REG_OFFSET_LO, end_b) == -1, "frame B has no OFFSET commit");
    if (RING_EN) begin
      check(ring_access(end_b, strobes, wdata) == 2 && strobes == (8'h01 << ring_lane) &&
            wdata[8*ring_lane+:8] == 8'h02, $sformatf(
            "frame B RING commit: strobes %b byte %h, expected %b and 02",
            strobes, wdata[8*ring_lane+:8], 8'h01 << ring_lane));
    end else begin
      check(ring_access(end_cycle, strobes, wdata) == -1, "no RING commit without the ring");
    end
    host_read(REG_DELAY, data);
    check(data[31:0] == 32'h4433_6641, $sformatf("DELAY %h, expected 44336641", data[31:0]));
    host_read(REG_OFFSET_LO, data);
    check(data == 64'h51, $sformatf("OFFSET %h, expected 51", data));
    host_read(REG_DG_STATUS, data);
    check(data[1], $sformatf("SPACING set, DG_STATUS %h", data[10:0]));
  endtask

  // One datagram access on the path as the testbench expects it
  typedef struct {
    logic [11:2] addr;
    bit          rd;
    bit          wr;
    logic [7:0]  strobes;
    logic [63:0] data;
  } path_access_t;

  // Byte mask of a set of byte strobes
  function automatic logic [63:0] mask_of(input logic [7:0] strobes);
    for (int b = 0; b < 8; b++) mask_of[8*b+:8] = {8{strobes[b]}};
  endfunction

  // Length of the stream, in clocks
  localparam int STREAM_CLOCKS = 2 * SEQ_BUDGET;

  // Byte of the stream in clock K of pattern P: its address, and whether it reads and arms
  function automatic void stream_byte(input int pattern, input int k, output logic [11:0] addr,
                                      output bit rd, output bit arm);
    logic [11:0] groups[3];
    groups = '{REG_RX0_LO, REG_RX1, REG_SERVO_STATUS};
    case (pattern)
      0: begin
        addr = 12'(groups[k%3] + k % 8);
        rd   = 1'b1;
        arm  = 1'b0;
      end
      1: begin
        addr = 12'(REG_RX_ARM + k % 4);
        rd   = 1'b0;
        arm  = 1'b1;
      end
      2: begin
        addr = (k % 2 == 0) ? 12'(groups[(k/2)%2] + k % 8) : 12'(REG_RX_ARM + k % 4);
        rd   = k % 2 == 0;
        arm  = k % 2 == 1;
      end
      default: begin
        addr = (k % 2 == 0) ? 12'(REG_RX_ARM + k % 4) : 12'(REG_RX0_LO + k % 8);
        rd   = 1'b1;
        arm  = k % 2 == 0;
      end
    endcase
  endfunction

  // A frame ends good at edge F with DELAY, OFFSET and RING bytes staged, with or
  // without a group read in the same clock, and the next frame opens at F + 1. From
  // F + 2 on the new frame presents a byte in every clock, each a read of a group
  // other than the snapshot's, an RX_ARM write or both, so that every byte it can
  // make an access does. The testbench works out from the specification's rules
  // which accesses go ahead of the waiting commits and which are dropped, the clock
  // of every access and every read byte, and checks each commit against the bound.
  task automatic commit_bound_stream();
    string pattern_name[4] = '{"group reads", "RX_ARM writes", "reads and RX_ARM writes",
                               "RX_ARM reads and writes with group reads"};
    path_access_t want_at[longint];
    path_access_t seen;
    logic [63:0] data;
    logic [11:0] addr;
    logic [11:3] snap_group;
    logic [7:0] want;
    logic [7:0] delay_byte;
    logic [7:0] offset_byte;
    logic [7:0] ring_byte;
    logic [1:0] delay_lane;
    logic [2:0] offset_lane;
    logic [2:0] ring_lane;
    longint end_cycle;
    logic [11:0] commit_addr[3];
    longint table_at[3];
    longint commit_at[3];
    longint at;
    int commits;
    int dropped;
    int matched;
    bit snap_valid;
    bit ahead;
    bit rd;
    bit arm;
    bit rd_new;
    bit go;

    commits = RING_EN ? 3 : 2;
    commit_addr = '{REG_DELAY, REG_OFFSET_LO, REG_RING};
    for (int end_byte = 0; end_byte < 2; end_byte++) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        $display("test: commit bound, a stream of %s after a frame end %s a group read",
                 pattern_name[pattern], end_byte ? "with" : "without");
        delay_lane  = 2'(pattern + end_byte);
        offset_lane = 3'(2 * pattern + end_byte);
        ring_lane   = 3'(REG_RING[2:0] + 3 - pattern);
        delay_byte  = 8'(8'h60 + 8 * pattern + end_byte);
        offset_byte = 8'(8'h90 + 8 * pattern + end_byte);
        ring_byte   = 8'(8'h01 << pattern);
        host_write(REG_DELAY, 64'h0000_0000_1234_5678, 8'h0F);
        host_write(REG_OFFSET_LO, 64'h0, 8'hFF);
        host_write(REG_DG_STATUS, 64'h7FF, 8'h03);
        access_log.delete();
        access_cycle.delete();
        want_at.delete();

        // Frame A stages one byte of each register
        start_frame();
        idle(45);
        byte_slot(12'(REG_DELAY + delay_lane), 1'b0, 1'b1, delay_byte, 8'h00);
        byte_slot(12'(REG_OFFSET_LO + offset_lane), 1'b0, 1'b1, offset_byte, 8'h00);
        byte_slot({REG_RING[11:3], ring_lane}, 1'b0, 1'b1, ring_byte, 8'h00);
        idle(45);

        // Frame end at edge F, with the frame's last read when asked
        @(negedge i_clk);
        frame_end = 1'b1;
        frame_ok = 1'b1;
        frame_circ = 1'b0;
        dg_valid = end_byte;
        dg_addr = 12'h0E9;
        dg_read = 1'b1;
        dg_write = 1'b0;
        end_cycle = cycle;
        if (end_byte) begin
          exp_data.push_back(other_group(9'(12'h0E9 >> 3))[15:8]);
          exp_due.push_back(end_cycle + DG_RD_LATENCY);
          want_at[end_cycle+1] = '{addr: 10'(12'h0E8 >> 2), rd: 1'b1, wr: 1'b0, strobes: '0,
                                   data: '0};
        end

        // Commits in the clocks of the table
        for (int j = 0; j < commits; j++) begin
          table_at[j]  = end_cycle + 1 + end_byte + j;
          commit_at[j] = table_at[j];
        end

        // Next frame at F + 1, then a byte in every clock
        drive_clock(1'b1, 1'b0, 1'b0, 12'h000, 1'b0, 1'b0, 8'h00);
        snap_valid = 1'b0;
        ahead = 1'b0;
        dropped = 0;
        for (int k = 0; k < STREAM_CLOCKS; k++) begin
          stream_byte(pattern, k, addr, rd, arm);
          @(negedge i_clk);
          sof = 1'b0;
          frame_end = 1'b0;
          dg_valid = 1'b1;
          dg_addr = addr;
          dg_read = rd;
          dg_write = arm;
          dg_wdata = 8'(8'hC0 + k);
          at = cycle;

          // Access of the byte: the first one sampled before the clock of the last
          // commit goes ahead and moves the commits that have not competed by then one
          // clock later, and any later one before that clock is dropped
          rd_new = rd && !(snap_valid && snap_group == addr[11:3]);
          go = 1'b0;
          if (rd_new || arm) begin
            go = 1'b1;
            if (at < commit_at[commits-1]) begin
              if (!ahead) begin
                ahead = 1'b1;
                for (int j = 0; j < commits; j++) if (commit_at[j] > at) commit_at[j]++;
              end else begin
                go = 1'b0;
                dropped++;
              end
            end
          end
          if (go) begin
            want_at[at+1] = '{addr: addr[11:2], rd: rd_new, wr: arm,
                              strobes: arm ? 8'h01 << addr[2:0] : 8'h00,
                              data: {8{8'(8'hC0 + k)}}};
          end

          // Read byte: the snapshot, the group read on the path, or zero when dropped
          if (rd) begin
            want = (rd_new && !go) ? 8'h00 : other_group(addr[11:3])[8*addr[2:0]+:8];
            exp_data.push_back(want);
            exp_due.push_back(at + DG_RD_LATENCY);
          end
          if (rd_new && go) begin
            snap_valid = 1'b1;
            snap_group = addr[11:3];
          end
        end
        idle(SEQ_BUDGET + 1);
        end_frame(1'b1);
        idle(SEQ_BUDGET);

        // Commits with the bytes that frame A staged
        want_at[commit_at[0]] = '{addr: REG_DELAY[11:2], rd: 1'b0, wr: 1'b1,
                                  strobes: 8'h01 << delay_lane,
                                  data: 64'(delay_byte) << (8 * delay_lane)};
        want_at[commit_at[1]] = '{addr: REG_OFFSET_LO[11:2], rd: 1'b0, wr: 1'b1,
                                  strobes: 8'h01 << offset_lane,
                                  data: 64'(offset_byte) << (8 * offset_lane)};
        if (RING_EN) begin
          want_at[commit_at[2]] = '{addr: REG_RING[11:2], rd: 1'b0, wr: 1'b1,
                                    strobes: 8'h01 << ring_lane,
                                    data: 64'(ring_byte) << (8 * ring_lane)};
        end

        // Each commit lands within one clock of its table clock, and by F + 5
        for (int j = 0; j < commits; j++) begin
          at = access_at(commit_addr[j], end_cycle);
          check(at > 0 && end_cycle + at <= table_at[j] + 1 && at <= 5, $sformatf(
                "commit of %h at F + %0d, bound F + %0d", commit_addr[j], at,
                table_at[j] + 1 - end_cycle));
        end
        $display("  commits at F + %0d, F + %0d%s, %0d accesses dropped",
                 access_at(commit_addr[0], end_cycle), access_at(commit_addr[1], end_cycle),
                 RING_EN ? $sformatf(" and F + %0d", access_at(commit_addr[2], end_cycle)) : "",
                 dropped);

        // Every access of the window in its clock, and nothing else
        matched = 0;
        for (int i = 0; i < access_log.size(); i++) begin
          at = access_cycle[i];
          if (at <= end_cycle) continue;
          seen = '{addr: access_log[i].addr, rd: access_log[i].rd, wr: access_log[i].wr,
                   strobes: access_log[i].wstrb, data: access_log[i].wdata};
          if (!want_at.exists(at)) begin
            check(1'b0, $sformatf("access to %h at F + %0d, none expected",
                                  {seen.addr, 2'b00}, at - end_cycle));
          end else begin
            path_access_t want_access;
            want_access = want_at[at];
            matched++;
            check(seen.addr == want_access.addr && seen.rd == want_access.rd &&
                  seen.wr == want_access.wr && (!seen.wr || (seen.strobes ==
                  want_access.strobes && (seen.data & mask_of(seen.strobes)) ==
                  (want_access.data & mask_of(want_access.strobes)))),
                  $sformatf("access at F + %0d: %h rd %b wr %b strobes %b, expected %h %b %b %b",
                            at - end_cycle, {seen.addr, 2'b00}, seen.rd, seen.wr, seen.strobes,
                            {want_access.addr, 2'b00}, want_access.rd, want_access.wr,
                            want_access.strobes));
          end
        end
        check(matched == want_at.num(), $sformatf("%0d of %0d expected accesses seen", matched,
                                                  want_at.num()));

        // Registers and status after the commits
        host_read(REG_DELAY, data);
        check(data[31:0] == ((32'h1234_5678 & ~(32'hFF << (8 * delay_lane))) |
                             (32'(delay_byte) << (8 * delay_lane))),
              $sformatf("DELAY %h after the commit", data[31:0]));
        host_read(REG_OFFSET_LO, data);
        check(data == 64'(offset_byte) << (8 * offset_lane),
              $sformatf("OFFSET %h after the commit", data));
        host_read(REG_DG_STATUS, data);
        check(data[1], $sformatf("SPACING set, DG_STATUS %h", data[10:0]));
        check(exp_data.size() == 0, $sformatf("%0d read bytes still due", exp_data.size()));
      end
    end
  endtask

  // Test sequence
  // Log every pair arm with its clock
  longint     pair_cycle[$];
  pair_mode_e pair_mode [$];
  always @(posedge i_clk) begin
    if (i_rst_n && pair_arm.valid) begin
      pair_cycle.push_back(cycle);
      pair_mode.push_back(pair_arm.mode);
    end
  end

  // Ignored-write count and IGNORED bit as the host reads them
  task automatic read_ignored(output int count, output bit flag);
    logic [63:0] data;
    host_read(REG_DG_STATUS, data);
    count = int'(data[47:32]);
    flag  = data[7];
  endtask

  // Clear the ignored-write count and the status
  task automatic clear_ignored();
    host_write(REG_DG_IGNORED, 64'h0, 8'hF0);
    host_write(REG_DG_STATUS, 64'hFF, 8'h03);
  endtask

  // One frame with the given PAIR_ARM bytes and end; WANT_ARM and WANT_MODE are the
  // arm that the frame must give out in the clock after its end, and WANT_IGNORED
  // the number of its bytes that must be counted
  task automatic pair_frame(input string what, input int bytes, input logic [11:0] addrs[4],
                            input logic [7:0] values[4], input bit owners[4], input bit ok,
                            input bit end_byte, input bit want_arm, input pair_mode_e want_mode,
                            input int want_ignored);
    longint end_cycle;
    longint frame_start;
    int count;
    bit flag;

    $display("  %s", what);
    clear_ignored();
    pair_cycle.delete();
    pair_mode.delete();
    frame_start = cycle;
    start_frame();
    idle(45);
    for (int i = 0; i < bytes - int'(end_byte); i++) begin
      pair_dg = owners[i];
      byte_slot(addrs[i], 1'b0, 1'b1, values[i], 8'h00, 2);
    end
    pair_dg = 1'b0;
    idle(45);
    if (end_byte) begin
      pair_dg = owners[bytes-1];
      end_frame_with_byte(ok, addrs[bytes-1], 1'b0, 1'b1, values[bytes-1], 8'h00, end_cycle);
      pair_dg = 1'b0;
    end else begin
      end_frame_at(ok, end_cycle);
    end
    idle(50);

    check(pair_cycle.size() == int'(want_arm), $sformatf(
          "%s: %0d arms given out, expected %0d", what, pair_cycle.size(), want_arm));
    if (want_arm && pair_cycle.size() == 1) begin
      check(pair_cycle[0] == end_cycle + 1 && pair_mode[0] == want_mode, $sformatf(
            "%s: arm %0d clocks after the frame end with mode %s, expected 1 and %s",
            what, pair_cycle[0] - end_cycle, pair_mode[0].name(), want_mode.name()));
    end
    check(accesses_since(frame_start) == 0, $sformatf(
          "%s: %0d register path accesses, expected none", what, accesses_since(frame_start)));
    read_ignored(count, flag);
    check(count == want_ignored && flag == (want_ignored != 0), $sformatf(
          "%s: DG_IGNORED %0d and IGNORED %0d, expected %0d", what, count, flag, want_ignored));
  endtask

  // Pair arm staging: bit 0 of a byte at PAIR_ARM while datagrams own the pair,
  // the last one of the frame, given out only at a good frame end
  task automatic pair_arm_tests();
    logic [11:0] addrs [4];
    logic [ 7:0] values[4];
    bit          owners[4];
    bit          built;
    longint      end_cycle;
    longint      delay_at;
    longint      offset_at;

    $display("test: pair arm staging (PTP_EN %0d)", PTP_EN);
    built = PTP_EN;

    addrs  = '{REG_PAIR_ARM, REG_PAIR_ARM, REG_PAIR_ARM, REG_PAIR_ARM};
    owners = '{1'b1, 1'b1, 1'b1, 1'b1};
    values = '{8'h01, 8'h00, 8'h00, 8'h00};
    pair_frame("SYNC0 arm, good end", 1, addrs, values, owners, 1'b1, 1'b0, built, PAIR_SYNC0,
               built ? 0 : 1);
    values = '{8'h00, 8'h00, 8'h00, 8'h00};
    pair_frame("NOW arm, good end", 1, addrs, values, owners, 1'b1, 1'b0, built, PAIR_NOW,
               built ? 0 : 1);
    values = '{8'h01, 8'hFE, 8'h00, 8'h00};
    pair_frame("a later byte replaces the mode, bits 7:1 ignored", 2, addrs, values, owners, 1'b1,
               1'b0, built, PAIR_NOW, built ? 0 : 2);
    values = '{8'h00, 8'h01, 8'h00, 8'h00};
    pair_frame("NOW then SYNC0", 2, addrs, values, owners, 1'b1, 1'b0, built, PAIR_SYNC0,
               built ? 0 : 2);

    // Bad end and abort discard the arm, and a later good frame does not bring it back
    values = '{8'h01, 8'h00, 8'h00, 8'h00};
    pair_frame("bad frame end", 1, addrs, values, owners, 1'b0, 1'b0, 1'b0, PAIR_NOW,
               built ? 0 : 1);
    pair_frame("good frame after the bad one, no arm byte", 0, addrs, values, owners, 1'b1, 1'b0,
               1'b0, PAIR_NOW, 0);

    $display("  abort");
    clear_ignored();
    pair_cycle.delete();
    start_frame();
    idle(45);
    pair_dg = 1'b1;
    byte_slot(REG_PAIR_ARM, 1'b0, 1'b1, 8'h01, 8'h00);
    pair_dg = 1'b0;
    idle(45);
    start_frame();
    idle(45);
    end_frame_at(1'b1, end_cycle);
    idle(50);
    check(pair_cycle.size() == 0, $sformatf("abort: %0d arms given out, expected none",
                                            pair_cycle.size()));

    // Byte in the clock of the frame end belongs to the frame
    values = '{8'h01, 8'h00, 8'h00, 8'h00};
    pair_frame("byte in the frame-end clock, good end", 1, addrs, values, owners, 1'b1, 1'b1, built,
               PAIR_SYNC0, built ? 0 : 1);
    values = '{8'h01, 8'h00, 8'h00, 8'h00};
    pair_frame("byte in the frame-end clock replaces the staged mode", 2, addrs, values, owners,
               1'b1, 1'b1, built, PAIR_NOW, built ? 0 : 2);
    values = '{8'h01, 8'h00, 8'h00, 8'h00};
    pair_frame("byte in the frame-end clock, bad end", 1, addrs, values, owners, 1'b0, 1'b1, 1'b0,
               PAIR_NOW, built ? 0 : 1);

    // Owner in the clock of the strobe decides
    owners = '{1'b0, 1'b0, 1'b0, 1'b0};
    values = '{8'h01, 8'h00, 8'h00, 8'h00};
    pair_frame("host owns the pair", 1, addrs, values, owners, 1'b1, 1'b0, 1'b0, PAIR_NOW, 1);
    pair_frame("host owns the pair, byte in the frame-end clock", 1, addrs, values, owners, 1'b1,
               1'b1, 1'b0, PAIR_NOW, 1);
    owners = '{1'b1, 1'b0, 1'b0, 1'b0};
    values = '{8'h01, 8'h00, 8'h00, 8'h00};
    pair_frame("owner changes after the arm byte", 2, addrs, values, owners, 1'b1, 1'b0, built,
               PAIR_SYNC0, built ? 1 : 2);

    // Other bytes of the word and the other PTP registers are ignored and counted
    owners = '{1'b1, 1'b1, 1'b1, 1'b1};
    addrs  = '{12'(REG_PAIR_ARM + 1), 12'(REG_PAIR_ARM + 2), 12'(REG_PAIR_ARM + 3), REG_PAIR_STATUS};
    values = '{8'h01, 8'h01, 8'h01, 8'h01};
    pair_frame("bytes 1 to 3 of PAIR_ARM and PAIR_STATUS", 4, addrs, values, owners, 1'b1, 1'b0,
               1'b0, PAIR_NOW, 4);
    addrs  = '{REG_PTP_CTRL, REG_PTP_TRIM, REG_PTP_LOAD_HI, 12'(REG_PTP_STEP_HI + 3)};
    pair_frame("PTP_CTRL, PTP_TRIM, PTP_LOAD and PTP_STEP", 4, addrs, values, owners, 1'b1, 1'b0,
               1'b0, PAIR_NOW, 4);

    // The arm leaves the commit clocks of DELAY and OFFSET as they are
    $display("  arm beside DELAY and OFFSET");
    pair_cycle.delete();
    pair_mode.delete();
    start_frame();
    idle(45);
    byte_slot(REG_DELAY, 1'b0, 1'b1, delay_mirror[7:0], 8'h00);
    byte_slot(REG_OFFSET_LO, 1'b0, 1'b1, 8'h00, 8'h00);
    pair_dg = 1'b1;
    byte_slot(REG_PAIR_ARM, 1'b0, 1'b1, 8'h01, 8'h00);
    pair_dg = 1'b0;
    idle(45);
    end_frame_at(1'b1, end_cycle);
    idle(50);
    delay_at  = access_at(REG_DELAY, end_cycle);
    offset_at = access_at(REG_OFFSET_LO, end_cycle);
    check(delay_at == 1 && offset_at == 2, $sformatf(
          "DELAY and OFFSET compete %0d and %0d clocks after the frame end, expected 1 and 2",
          delay_at, offset_at));
    check(pair_cycle.size() == int'(built) && (!built || pair_cycle[0] == end_cycle + 1),
          "arm given out beside the commits in the clock after the frame end");
    clear_ignored();
  endtask

  initial begin
    logic [63:0] data;
    logic [63:0] written;
    logic [31:0] want;
    logic [63:0] old_offset;
    bit range;
    int count;
    longint reset_end;
    string only_test;

    sof = 1'b0;
    sof_gbe = 1'b0;
    dg_valid = 1'b0;
    dg_addr = '0;
    dg_read = 1'b0;
    dg_write = 1'b0;
    dg_wdata = '0;
    frame_end = 1'b0;
    frame_ok = 1'b0;
    frame_circ = 1'b0;
    rev_active = '0;
    port_speed = '0;
    stale_event = 1'b0;
    arm_start = 1'b0;
    ctrl = '0;
    step = 1'b0;
    pair_dg = 1'b0;
    host_req = '0;
    $display("tb_dgram: start");

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Run one directed test alone when one is named
    if ($value$plusargs("TEST=%s", only_test)) begin
      if (only_test == "commit_after_early_sof") commit_after_early_sof();
      else if (only_test == "commit_wait_new_frame") commit_wait_new_frame();
      else if (only_test == "commit_bound_stream") commit_bound_stream();
      else if (only_test == "pair_arm") pair_arm_tests();
      else begin
        failed++;
        $display("unknown test %s", only_test);
      end
      idle(10);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_dgram failed");
      $finish;
    end

    // Bytes before the first start of frame
    $display("test: bytes before the first start of frame");
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, 8'h00);
    byte_slot(12'h040, 1'b1, 1'b1, 8'h12, 8'h00);
    byte_slot(REG_RX_ARM, 1'b0, 1'b1, 8'h01, 8'h00);
    byte_slot(REG_DELAY, 1'b0, 1'b1, 8'h34, 8'h00);
    end_frame(1'b1);
    idle(SEQ_BUDGET + 8);
    host_read(REG_DG_STATUS, data);
    check(data == 64'h0, $sformatf("no status or count before the first frame, %h", data));

    // Check that nothing used the register path since reset, because strobes and
    // frame ends outside a frame make no access
    check(accesses_since(0) == 0, $sformatf(
          "no register path access before the first start of frame, %0d seen", accesses_since(0)));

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
    reset_end = cycle;
    byte_slot(REG_SYSTIME_LO, 1'b1, 1'b0, 8'h00, 8'h00);
    end_frame(1'b1);
    idle(SEQ_BUDGET);
    host_read(REG_OFFSET_LO, data);
    check(data == 64'h0, "OFFSET zero after reset");
    check(offset_out == 64'h0, "offset in force zero after reset");
    host_read(REG_DG_STATUS, data);
    check(data == 64'h0, "status zero after reset");
    check(accesses_since(reset_end) == 0, $sformatf(
          "no register path access after a reset in mid-frame, %0d seen",
          accesses_since(reset_end)));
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

    // Cable redundancy, from a reset
    $display("test: ring checks (RING_EN %0d, GBE_EN %0d)", RING_EN, GBE_EN);
    quiet_reset();
    begin
      longint end_cycle;
      logic [7:0] strobes;
      logic [63:0] ring_data;
      logic [2:0] lane0;
      logic [2:0] lane1;
      logic [2:0] lane2;
      int clears;
      int kept;
      int errors;
      int probes;

      // The flag forgets events until the first DELAY write
      $display("  events before the first DELAY write");
      pulse(1'b1, 1'b0);
      idle(5);
      pulse(1'b1, 1'b1);
      idle(5);
      expect_stale(1'b0, "events before the first DELAY write");
      host_delay_with_event(-1);
      idle(4);
      expect_stale(1'b0, "first DELAY write two clocks after an event");

      // An event in clock w - 1 of the first write already counts
      quiet_reset();
      host_delay_with_event(0);
      idle(4);
      expect_stale(1'b1, "event in the clock before the first DELAY write");
      quiet_reset();
      host_delay_with_event(1);
      idle(4);
      expect_stale(1'b1, "event in the clock of the first DELAY write");

      // Events after a write set the flag at the end of clock c + 1, which the
      // probe checks in every clock, and a change of the flag raises no interrupt
      quiet_reset();
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h01);
      idle(3);
      errors = irq_err_count;
      probes = m_probes;
      pulse(1'b1, 1'b0);
      idle(6);
      check(m_probes >= probes + 7, "the probe saw the clocks around the event");
      check(irq_err_count == errors, "a stale event raises no error interrupt");
      expect_stale(1'b1, "stale event after a DELAY write");
      host_write(REG_DG_STATUS, 64'h1_0000, 8'h04);
      expect_stale(1'b1, "DELAY_STALE ignores a write of one");

      // Host writes clear the flag, unless an event arrives in clock w or w + 1
      $display("  host writes of DELAY");
      host_delay_with_event(-1);
      idle(3);
      expect_stale(1'b0, "event two clocks before the write");
      host_delay_with_event(0);
      idle(3);
      expect_stale(1'b1, "event in the clock before the write");
      host_delay_with_event(1);
      idle(3);
      expect_stale(1'b1, "event in the clock of the write");
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h00);
      expect_stale(1'b1, "a write with every DELAY strobe low keeps the flag");
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h08);
      expect_stale(1'b0, "a write of one DELAY byte clears the flag");

      // Datagram commits clear only after an arm that follows the event, from a
      // frame opened after that arm
      $display("  datagram commits of DELAY");
      pulse(1'b1, 1'b0);
      idle(60);
      clears = m_clears;
      kept   = m_kept;
      ring_frame("commit with no arm after the event", 1'b0, 1'b1, 32'h0000_2100, end_cycle);
      check(m_kept == kept + 1, "commit with no arm after the event keeps the flag");
      check(dropped_with(end_cycle, 3'b100), "the stale flag drops that frame's difference");
      expect_stale(1'b1, "commit with no arm after the event");
      pulse(1'b0, 1'b1);
      idle(60);
      ring_frame("commit from a frame opened after the arm", 1'b0, 1'b1, 32'h0000_2200, end_cycle);
      check(m_clears == clears + 1, "commit after the arm clears the flag");
      expect_stale(1'b0, "commit from a frame opened after the arm");
      ring_frame("difference with the flag clear", 1'b0, 1'b0, 32'h0, end_cycle);
      check(dropped_with(end_cycle, 3'b000), "difference delivered with the flag clear");

      pulse(1'b1, 1'b0);
      idle(10);
      kept = m_kept;
      start_frame();
      idle(10);
      pulse(1'b0, 1'b1);
      ring_frame("commit from a frame opened before the arm", 1'b0, 1'b1, 32'h0000_2300, end_cycle,
                 1'b1);
      check(m_kept == kept + 1, "commit from a frame opened before the arm keeps the flag");
      expect_stale(1'b1, "commit from a frame opened before the arm");

      pulse(1'b1, 1'b1);
      idle(60);
      kept = m_kept;
      ring_frame("arm in the clock of the event", 1'b0, 1'b1, 32'h0000_2400, end_cycle);
      check(m_kept == kept + 1, "an arm in the clock of the event does not count");
      expect_stale(1'b1, "arm in the clock of the event");

      idle(10);
      pulse(1'b0, 1'b1, 1'b1);
      clears = m_clears;
      ring_frame("frame opened in the clock after the arm", 1'b0, 1'b1, 32'h0000_2500, end_cycle,
                 1'b1);
      check(m_clears == clears + 1, "a frame opened in the clock after the arm counts");
      expect_stale(1'b0, "frame opened in the clock after the arm");

      pulse(1'b1, 1'b0);
      idle(10);
      kept = m_kept;
      start_frame();
      arm_start = 1'b1;
      ring_frame("frame opened in the clock of the arm", 1'b0, 1'b1, 32'h0000_2600, end_cycle,
                 1'b1);
      check(m_kept == kept + 1, "a frame opened in the clock of the arm does not count");
      expect_stale(1'b1, "frame opened in the clock of the arm");

      // An event in clock F - 1 to F + 1 keeps the flag against the commit in
      // F + 2, and one in F + 2 sets it again after the commit has cleared it
      for (int arrival = 0; arrival <= 3; arrival++) begin
        pulse(1'b0, 1'b1);
        idle(10);
        kept   = m_kept;
        clears = m_clears;
        start_frame();
        idle(45);
        byte_slot(REG_DELAY, 1'b0, 1'b1, 8'h27, 8'h00);
        idle(45);
        circ_mark = 1'b0;
        @(negedge i_clk);
        frame_end = 1'b1;
        frame_ok = 1'b1;
        frame_circ = 1'b0;
        stale_event = arrival == 0;
        end_cycle = cycle;
        @(negedge i_clk);
        frame_end   = 1'b0;
        stale_event = 1'b0;
        if (arrival > 1) idle(arrival - 1);
        if (arrival > 0) begin
          stale_event = 1'b1;
          @(negedge i_clk);
          stale_event = 1'b0;
        end
        idle(45);
        delay_mirror[7:0] = 8'h27;
        check(access_at(REG_DELAY, end_cycle) == 1, "DELAY commit competes at F + 1");
        check(arrival < 3 ? m_kept == kept + 1 : m_clears == clears + 1, $sformatf(
              "event arriving in clock F + %0d against the commit in F + 2", arrival));
        expect_stale(1'b1, $sformatf("event arriving in F + %0d", arrival));
      end
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h0F);

      // OLD_DELAY drops, and the flag of clock F decides
      $display("  differences against the stale flag");
      pulse(1'b1, 1'b0);
      idle(60);
      ring_frame("difference while the flag is set", 1'b0, 1'b0, 32'h0, end_cycle);
      check(dropped_with(end_cycle, 3'b100), "difference dropped with OLD_DELAY");
      host_write(REG_DG_STATUS, 64'h400, 8'h02);
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h0F);
      start_frame();
      idle(45);
      for (int i = 0; i < 8; i++)
      byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, frame_comp[8*i+8+:8], 8'h00);
      idle(45);
      @(negedge i_clk);
      frame_end = 1'b1;
      frame_ok = 1'b1;
      frame_circ = 1'b0;
      stale_event = 1'b1;
      end_cycle = cycle;
      @(negedge i_clk);
      frame_end   = 1'b0;
      stale_event = 1'b0;
      idle(50);
      check(m_stale && dropped_with(end_cycle, 3'b000),
            "flag set at the end of clock F leaves that frame's difference");
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h0F);

      // Circulating mark against both orientations, REV_ACTIVE of clock F
      $display("  circulating mark");
      for (int n = 0; n < 4; n++) begin
        rev_active = n[1] ? 4'b0100 : 4'b0000;
        ring_frame($sformatf("mark %0d with REV_ACTIVE %b", n[0], rev_active), n[0], 1'b0, 32'h0,
                   end_cycle);
        check(dropped_with(end_cycle, (n[0] != n[1]) ? 3'b010 : 3'b000), $sformatf(
              "mark %0d against REV_ACTIVE %b", n[0], rev_active));
      end
      for (int late = 0; late < 2; late++) begin
        rev_active = 4'b0000;
        start_frame();
        idle(45);
        for (int i = 0; i < 4; i++)
        byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, frame_comp[8*i+8+:8], 8'h00);
        idle(44);
        if (late == 0) begin
          @(negedge i_clk);
          rev_active = 4'b1010;
        end
        circ_mark = 1'b1;
        end_frame_at(1'b1, end_cycle);
        rev_active = 4'b1010;
        idle(50);
        check(dropped_with(end_cycle, late ? 3'b010 : 3'b000), $sformatf(
              "REV_ACTIVE that changes %s clock F", late ? "after" : "before"));
      end
      rev_active = 4'b0000;
      circ_mark  = 1'b0;
      start_frame();
      idle(45);
      byte_slot(REG_SYSTIME_LO, 1'b0, 1'b1, 8'h00, 8'h00);
      idle(45);
      circ_mark = 1'b1;
      end_frame_at(1'b1, end_cycle);
      idle(45);
      start_frame();
      idle(45);
      for (int i = 0; i < 8; i++) byte_slot(12'(REG_SYSTIME_LO + i), 1'b0, 1'b1, 8'h00, 8'h00);
      idle(45);
      end_frame(1'b0);
      idle(50);
      circ_mark = 1'b0;
      check(m_bits[9] == RING_EN, "marks were compared");
      host_read(REG_DG_STATUS, written);
      check(
          written[9] == RING_EN && written[4] && written[2], $sformatf(
          "CIRC from the whole write only, PARTIAL and BAD_FRAME from the others, %h", written[10:0]
          ));
      host_write(REG_DG_STATUS, 64'h7FF, 8'h03);
      host_read(REG_DG_STATUS, written);
      check(written[10:0] == 11'h000, $sformatf(
            "CIRC and OLD_DELAY clear with one, %h", written[10:0]));

      // Speeds of the ports upstream of the processing
      $display("  speed record of reversed ports");
      port_speed = 4'b0000;
      rev_active = 4'b0000;
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h0F);
      idle(2);
      port_speed = 4'b0100;
      ring_frame("port 2 faster, forward", 1'b0, 1'b0, 32'h0, end_cycle);
      check(dropped_with(end_cycle, 3'b000), "forward port speed is not compared");
      rev_active = 4'b0100;
      ring_frame("port 2 faster, reversed", 1'b1, 1'b0, 32'h0, end_cycle);
      check(dropped_with(end_cycle, {2'b00, RING_EN}), $sformatf(
            "reversed port speed change drops with SPEED, model %b in clock %0d, end %0d",
            m_drop_bits,
            m_drop_cycle,
            end_cycle
            ));
      for (int late = 0; late < 2; late++) begin
        @(negedge i_clk);
        host_req = '0;
        host_req.wr = 1'b1;
        host_req.addr = REG_DELAY[11:2];
        host_req.wdata = {32'h0, delay_mirror};
        host_req.wstrb = 8'h01;
        host_pending = 1;
        port_speed = 4'b0100;
        @(negedge i_clk);
        port_speed = late ? 4'b0100 : 4'b0110;
        @(negedge i_clk);
        port_speed = 4'b0110;
        rev_active = 4'b0010;
        ring_frame($sformatf("port 1 speed changed in clock w%s of the write", late ? " + 1" : ""),
                   1'b1, 1'b0, 32'h0, end_cycle);
        check(dropped_with(end_cycle, {2'b00, late && RING_EN}), $sformatf(
              "the write records the port speed of its own clock, change in w%s", late ? " + 1" : ""
              ));
      end

      // Every cause of one drop sets its bit in clock F
      $display("  several causes in one drop");
      host_write(REG_DG_STATUS, 64'h7FF, 8'h03);
      pulse(1'b1, 1'b0);
      port_speed = 4'b0010;
      rev_active = 4'b0010;
      idle(60);
      errors = irq_err_count;
      ring_frame("stale, speed and circulating drops together", 1'b0, 1'b0, 32'h0, end_cycle);
      check(dropped_with(end_cycle, {2'b11, RING_EN}), "SPEED, CIRC and OLD_DELAY in one clock");
      if (RING_EN) begin
        check(irq_err_count == errors + 1 && last_irq_err_cycle == end_cycle + 1,
              "one error interrupt for the drop");
      end else begin
        check(irq_err_count == errors, "no drop and no error interrupt without the checks");
      end
      host_read(REG_DG_STATUS, written);
      check(written[10:8] == {RING_EN, RING_EN, GBE_EN && RING_EN}, $sformatf(
            "DG_STATUS after the drop %h", written[16:0]));
      host_write(REG_DG_STATUS, 64'h7FF, 8'h03);
      host_write(REG_DELAY, {32'h0, delay_mirror}, 8'h0F);
      port_speed = 4'b0000;
      rev_active = 4'b0000;

      // RING bytes are staged and committed after the other commits
      $display("  RING staging");

      // Lanes of the register path's 8-byte group, from the byte addresses
      lane0 = REG_RING[2:0];
      lane1 = 3'(REG_RING + 1);
      lane2 = 3'(REG_RING + 2);
      for (int n = 0; n < 4; n++) begin
        int want_clock;
        int ignored_before;
        host_read(REG_DG_STATUS, written);
        ignored_before = int'(written[47:32]);
        start_frame();
        idle(45);
        byte_slot(REG_RING, 1'b0, 1'b1, 8'h0A, 8'h00);
        byte_slot(12'(REG_RING + 2), 1'b0, 1'b1, 8'h5C, 8'h00);
        byte_slot(REG_RING, 1'b0, 1'b1, 8'h06, 8'h00);
        if (n >= 1) byte_slot(REG_DELAY, 1'b0, 1'b1, delay_mirror[7:0], 8'h00);
        if (n >= 2) byte_slot(REG_OFFSET_LO, 1'b0, 1'b1, 8'h00, 8'h00);
        idle(45);
        if (n == 3) begin
          end_frame_with_byte(1'b1, REG_RX_ARM, 1'b0, 1'b1, 8'h00, 8'h00, end_cycle);
        end else begin
          end_frame_at(1'b1, end_cycle);
        end
        idle(45);
        want_clock = (n == 0) ? 1 : (n == 1) ? 2 : (n == 2) ? 3 : 4;
        host_read(REG_DG_STATUS, written);
        if (RING_EN) begin
          check(ring_access(end_cycle, strobes, ring_data) == want_clock, $sformatf(
                "RING commit at n + %0d, expected n + %0d",
                ring_access(
                    end_cycle, strobes, ring_data
                ),
                want_clock
                ));
          check(
              strobes == ((8'h01 << lane0) | (8'h01 << lane2)) &&
                    ring_data[8*lane0+:8] == 8'h06 && ring_data[8*lane2+:8] == 8'h5C,
              $sformatf("RING commit strobes %b data %h", strobes, ring_data));
          check(written[47:32] == 16'(ignored_before), "RING bytes are not counted as ignored");
        end else begin
          check(ring_access(end_cycle, strobes, ring_data) == -1, "no RING commit without RING_EN");
          check(written[47:32] == 16'(ignored_before + 3) && written[7], $sformatf(
                "RING bytes ignored and counted, %0d", written[47:32]));
        end
      end
      host_write(REG_DG_STATUS, 64'hFF_0000_07FF, 8'h33);
      start_frame();
      idle(45);
      byte_slot(12'(REG_RING + 1), 1'b0, 1'b1, 8'h0E, 8'h00);
      idle(45);
      end_frame_at(1'b0, end_cycle);
      idle(45);
      check(ring_access(end_cycle, strobes, ring_data) == -1, "a bad frame discards RING");
      start_frame();
      idle(45);
      byte_slot(12'(REG_RING + 3), 1'b0, 1'b1, 8'h0E, 8'h00);
      idle(50);
      end_cycle = cycle;
      start_frame();
      idle(45);
      end_frame(1'b1);
      idle(45);
      check(ring_access(end_cycle, strobes, ring_data) == -1, "an aborted frame discards RING");
      start_frame();
      idle(45);
      end_frame_with_byte(1'b1, 12'(REG_RING + 1), 1'b0, 1'b1, 8'h0C, 8'h00, end_cycle);
      idle(45);
      check(ring_access(end_cycle, strobes, ring_data) == (RING_EN ? 1 : -1),
            "RING byte with the frame end commits alone at n + 1");
      if (RING_EN) begin
        check(strobes == (8'h01 << lane1) && ring_data[8*lane1+:8] == 8'h0C, $sformatf(
              "RING byte 1 committed in its lane, strobes %b data %h", strobes, ring_data));
      end
      host_write(REG_DG_STATUS, 64'hFF_0000_07FF, 8'h33);

      // Reset clears the flag and its memory
      $display("  reset");
      pulse(1'b1, 1'b0);
      idle(3);
      expect_stale(1'b1, "flag before the reset");
      quiet_reset();
      expect_stale(1'b0, "flag after the reset");
      pulse(1'b1, 1'b0);
      idle(3);
      expect_stale(1'b0, "event after the reset, before a DELAY write");
      check(m_probes > 1000 && (m_stale_probes > 100 || !RING_EN), $sformatf(
            "DG_STATUS compared in %0d clocks, %0d with the flag set", m_probes, m_stale_probes));
    end
    idle(20);

    quiet_reset();
    pair_arm_tests();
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
