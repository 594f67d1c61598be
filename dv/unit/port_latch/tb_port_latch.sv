// Port receive latch unit testbench

module tb_port_latch
  import odc_pkg::*;
#(
    parameter int NUM_PORTS    = 4,
    parameter bit LOOP_DIFF_EN = 1'b1,
    parameter bit GBE_EN       = 1'b1
);

  localparam int LAST_PORT = MAX_PORTS - 1;
  localparam int WATCHDOG = 400_000;
  localparam int FIRST_JOB = int'(JOB_FRAME);
  localparam int SOURCES = int'(JOB_PORT3) - int'(JOB_FRAME) + 1;
  localparam bit TAGS_BUILT = LOOP_DIFF_EN && GBE_EN;

  // Clock and reset
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  // Unit ports
  logic      [      MAX_PORTS-1:0]      sof_valid;
  logic      [      MAX_PORTS-1:0]      sof_gbe;
  logic      [      MAX_PORTS-1:0][4:0] sof_phase;
  systime_t                             sys_time;
  logic                                 step;
  logic      [               31:0]      delay;
  logic      [               63:0]      offset;
  reg_req_t                             reg_req;
  reg_rsp_t                             reg_rsp;
  logic      [JOB_PORT3:JOB_FRAME]      seq_req;
  logic      [JOB_PORT3:JOB_FRAME]      seq_gnt;
  seq_opnd_t [JOB_PORT3:JOB_FRAME]      seq_opnd;
  seq_res_t                             seq_res;
  logic                                 irq_rx_done;
  logic                                 irq_speed;

  odc_port_latch #(
      .NUM_PORTS   (NUM_PORTS),
      .LOOP_DIFF_EN(LOOP_DIFF_EN),
      .GBE_EN      (GBE_EN)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sof_valid  (sof_valid),
      .i_sof_gbe    (sof_gbe),
      .i_sof_phase  (sof_phase),
      .i_time       (sys_time),
      .i_step       (step),
      .i_delay      (delay),
      .i_offset     (offset),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp),
      .o_seq_req    (seq_req),
      .i_seq_gnt    (seq_gnt),
      .o_seq_opnd   (seq_opnd),
      .i_seq_res    (seq_res),
      .o_irq_rx_done(irq_rx_done),
      .o_irq_speed  (irq_speed)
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

  // Time base model with steps
  logic [63:0] step_delta = '0;
  logic        step_now = 1'b0;
  logic        load_now = 1'b0;
  logic [63:0] load_ns = '0;
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (load_now) sys_time.ns <= load_ns;
    else
      {sys_time.ns, sys_time.frac} <= {sys_time.ns, sys_time.frac} + {64'd1, NOMINAL_FRAC} +
          (step_now ? {step_delta, 32'b0} : 96'b0);
    step <= step_now;
  end

  // Behavioral sequencer that follows the job table
  int   grant_hold = 0;
  int   seq_state = 0;
  int   seq_job = 0;
  int   seq_wait = 0;
  int   seq_left = 0;
  int   rr = 0;
  ts_t  seq_val        [       3];
  logic seq_flag       [       3];
  logic seq_has        [       3];
  int   seq_sel = 0;
  int   job_count      [NUM_JOBS];

  // Start-of-frame correction in 2^-8 ns: 3 ticks of 480 plus 30 per code and
  // a half step at 100 Mb/s, 4 ticks plus 16 per code up to 29 and a half step at 1 Gb/s
  function automatic ts_t conv_ts(input ts_t raw, input logic [4:0] code, input bit gbe);
    int correction;
    if (gbe) correction = 4 * 480 + 16 * (code > 29 ? 29 : int'(code)) + 8;
    else correction = 3 * 480 + 30 * int'(code[3:0]) + 15;
    return raw - ts_t'(correction);
  endfunction

  function automatic logic out_of_range(input ts_t value);
    return !(value[TS_W-1:31] == '0 || value[TS_W-1:31] == '1);
  endfunction

  always @(posedge i_clk) begin
    seq_gnt <= '0;
    seq_res <= '0;
    if (!i_rst_n) begin
      seq_state = 0;
    end else begin
      case (seq_state)
        0: begin
          if (|seq_req && grant_hold == 0) begin
            for (int n = 0; n < SOURCES; n++) begin
              if (seq_req[FIRST_JOB+(rr+n)%SOURCES]) begin
                seq_job = FIRST_JOB + (rr + n) % SOURCES;
                break;
              end
            end
            rr = (seq_job - FIRST_JOB + 1) % SOURCES;
            seq_gnt[seq_job] <= 1'b1;
            seq_state = 1;
          end
        end
        1: begin
          seq_opnd_t op;
          ts_t t;
          if (!seq_req[seq_job]) $error("FAIL: grant without request on job %0d", seq_job);
          op = seq_opnd[seq_job];
          job_count[seq_job]++;
          seq_has  = '{1'b1, 1'b1, 1'b1};
          seq_flag = '{1'b0, 1'b0, 1'b0};
          if (seq_job == int'(JOB_FRAME)) begin
            t = conv_ts(op.a, op.code, op.gbe);
            seq_val = '{t, t - op.b, t - op.c};
          end else begin
            ts_t loop;

            // Check the loop mode requested against the build
            check(op.mode[0] == LOOP_DIFF_EN, $sformatf(
                  "job %0d mode[0] %b, LOOP_DIFF_EN %0d", seq_job, op.mode[0], LOOP_DIFF_EN));

            t = {32'b0, 40'(conv_ts(op.a, op.code, op.gbe))};
            loop = {32'b0, 40'(t - op.b)} - op.c;
            seq_val = '{t, loop, {32'b0, 40'(t - op.d)}};
            seq_flag[1] = out_of_range(loop);
            seq_has[1] = op.mode[0];
          end
          seq_sel   = 0;
          seq_wait  = $urandom_range(0, 3);
          seq_state = 2;
        end
        2: begin
          if (seq_wait > 0) seq_wait--;
          else begin
            while (!seq_has[seq_sel]) seq_sel++;
            seq_res.valid <= 1'b1;
            seq_res.job   <= job_e'(seq_job);
            seq_res.sel   <= 2'(seq_sel);
            seq_res.last  <= (seq_sel == 2);
            seq_res.value <= seq_val[seq_sel];
            seq_res.flag  <= {1'b0, seq_flag[seq_sel]};
            seq_wait = $urandom_range(0, 2);
            if (seq_sel == 2) seq_state = 0;
            else seq_sel++;
          end
        end
        default: seq_state = 0;
      endcase
    end
  end

  // Expected gigabit status, kept by the model further down
  bit       m_known              [MAX_PORTS];
  bit       m_speed              [MAX_PORTS];
  bit       m_range_next;
  bit [3:0] m_changed_next;
  bit       m_range;
  bit [3:0] m_changed;
  bit       snap_range;
  bit [3:0] snap_changed;
  int       speed_irqs = 0;
  int       speed_irq_errors = 0;

  // Register path driver, one access per clock like the host interface
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input bit dg);
    @(negedge i_clk);
    reg_req = '0;
    reg_req.wr = 1'b1;
    reg_req.dg = dg;
    reg_req.addr = addr[11:2];
    if (addr[2]) begin
      reg_req.wdata[63:32] = data;
      reg_req.wstrb = 8'hF0;
    end else begin
      reg_req.wdata[31:0] = data;
      reg_req.wstrb = 8'h0F;
    end
    @(negedge i_clk);
    reg_req = '0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, output bit hit);
    @(negedge i_clk);
    reg_req = '0;
    reg_req.rd = 1'b1;
    reg_req.addr = addr[11:2];
    @(posedge i_clk);
    data = addr[2] ? reg_rsp.rdata[63:32] : reg_rsp.rdata[31:0];
    hit = reg_rsp.hit;
    snap_range = m_range;
    snap_changed = m_changed;
    @(negedge i_clk);
    reg_req = '0;
  endtask

  // Interrupt counter
  int irq_count = 0;
  always @(posedge i_clk) if (i_rst_n && irq_rx_done) irq_count++;

  // Model of CODE_RANGE, SPEED_CHANGED and the speed interrupt. An event in
  // clock s raises the interrupt in s + 1 and reads as set from s + 2.

  always @(posedge i_clk) begin
    bit       range_now;
    bit [3:0] changed_now;
    bit       clear_range;
    bit [3:0] clear_changed;
    bit       g;
    if (!i_rst_n) begin
      m_known = '{default: 0};
      m_speed = '{default: 0};
      m_range_next   <= 1'b0;
      m_changed_next <= '0;
      m_range        <= 1'b0;
      m_changed      <= '0;
    end else begin
      if (irq_speed != (m_changed_next != '0)) begin
        speed_irq_errors++;
        $error("FAIL: speed interrupt %0d, expected %0d", irq_speed, m_changed_next != '0);
      end
      if (irq_speed) speed_irqs++;
      range_now   = 1'b0;
      changed_now = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sof_valid[p]) begin
          g = GBE_EN && sof_gbe[p];
          if (g && sof_phase[p] >= 5'd30) range_now = 1'b1;
          if (m_known[p] && m_speed[p] != g) changed_now[p] = 1'b1;
          m_known[p] = 1'b1;
          m_speed[p] = g;
        end
      end
      clear_range   = 1'b0;
      clear_changed = '0;
      if (reg_req.wr && reg_req.addr[11:3] == REG_RX_ARM[11:3]) begin
        clear_range   = reg_req.wdata[32+4];
        clear_changed = reg_req.wdata[32+24+:4];
      end
      m_range_next <= range_now;
      m_changed_next <= changed_now;
      m_range <= (m_range && !clear_range) || m_range_next;
      m_changed <= (m_changed & ~clear_changed) | m_changed_next;
    end
  end

  // Expected values of one frame
  typedef struct {
    ts_t         raw0;
    logic [4:0]  code0;
    bit          gbe0;
    logic [39:0] rawk[1:3];
    logic [4:0]  codek[1:3];
    bit          gbek[1:3];
    bit          got[1:3];
    logic [63:0] offset;
  } frame_t;

  frame_t        cur;
  logic   [31:0] fwd            [      1:3];

  // Forwarding tags as written, and LOOP values as last read
  logic   [ 1:0] fwd_tag        [      1:3];
  logic   [31:0] loop_seen      [      1:3];

  // Speeds of the stimulus: 0 all 100 Mb/s, 1 all 1 Gb/s, 2 random, 3 from port_gbe
  int            speed_mode = 0;
  bit            port_gbe       [MAX_PORTS];

  function automatic bit pick_speed(input int p);
    case (speed_mode)
      1: return 1'b1;
      2: return 1'($urandom_range(0, 1));
      3: return port_gbe[p];
      default: return 1'b0;
    endcase
  endfunction

  // Codes 30 and 31 one time in eight at either speed, unless a code is forced
  int force_code = -1;

  function automatic logic [4:0] pick_code();
    if (force_code >= 0) return 5'(force_code);
    if ($urandom_range(0, 7) == 0) return 5'($urandom_range(30, 31));
    return 5'($urandom_range(0, 31));
  endfunction

  // Port-k returns scheduled as clock offsets from the port-0 start of frame
  int ret[1:3];

  // Run one frame of LEN clocks with an optional arm at ARM_AT (kind 1 datagram, 2 host)
  task automatic run_frame(input int len, input int arm_kind, input int arm_at,
                           input int step_at = -1, input bit arm_again = 1'b0,
                           input int extra_sof0_at = -1, input int arm2_at = -1);
    int c;
    cur = '{default: '0};
    cur.offset = offset;
    for (c = 0; c < len; c++) begin
      @(negedge i_clk);
      sof_valid = '0;
      reg_req   = '0;
      step_now  = (c == step_at);
      if (c == 0) begin
        sof_valid[0] = 1'b1;
        sof_phase[0] = pick_code();
        sof_gbe[0] = pick_speed(0);
        cur.raw0 = {sys_time.ns, sys_time.frac[31:24]};
        cur.code0 = sof_phase[0];
        cur.gbe0 = GBE_EN && sof_gbe[0];
      end
      if (c == extra_sof0_at) sof_valid[0] = 1'b1;
      for (int k = 1; k <= LAST_PORT; k++) begin
        if (c == ret[k] && c > 0) begin
          sof_valid[k] = 1'b1;
          sof_phase[k] = pick_code();
          sof_gbe[k]   = pick_speed(k);
          if (k < NUM_PORTS) begin
            cur.rawk[k]  = {sys_time.ns[31:0], sys_time.frac[31:24]};
            cur.codek[k] = sof_phase[k];
            cur.gbek[k]  = GBE_EN && sof_gbe[k];
            cur.got[k]   = 1'b1;
          end
        end
        // Echo starts of frame that must be ignored
        if (c == ret[k] + 7 && c > 7) sof_valid[k] = 1'b1;
      end
      if (c == arm2_at) begin
        reg_req.wr = 1'b1;
        reg_req.addr = REG_RX_ARM[11:2];
        reg_req.wstrb = 8'h01;
      end
      if ((c == arm_at || (arm_again && c == arm_at + 2)) && arm_kind != 0) begin
        reg_req.wr = 1'b1;
        reg_req.dg = (arm_kind == 1);
        reg_req.addr = REG_RX_ARM[11:2];
        reg_req.wdata = 64'(32'($urandom()));
        reg_req.wstrb = 8'h0F;
      end
    end
    @(negedge i_clk);
    sof_valid = '0;
    reg_req   = '0;
    step_now  = 1'b0;
  endtask

  // Compare the registers with the expected values of frame F
  task automatic check_meas(input frame_t f, input string tag, input bit expect_invalid = 1'b0);
    logic [31:0] data;
    bit hit;
    ts_t local0;
    ts_t t0;
    logic [3:0] valid;
    logic [3:0] speed;
    logic [3:1] mismatch;
    local0 = conv_ts(f.raw0, f.code0, f.gbe0) - {f.offset, 8'h00};
    t0 = conv_ts(f.raw0, f.code0, f.gbe0);
    valid = 4'b0001;
    speed = {3'b000, f.gbe0};
    mismatch = '0;
    reg_read(REG_RX0_LO, data, hit);
    check(hit && data == local0[39:8], $sformatf("%s RX0_LO %h expected %h", tag, data, local0[39:8]
          ));
    reg_read(REG_RX0_HI, data, hit);
    check(data == local0[71:40], $sformatf("%s RX0_HI %h expected %h", tag, data, local0[71:40]));
    reg_read(REG_RX_FRAC, data, hit);
    check(data[7:0] == local0[7:0], $sformatf(
          "%s RX_FRAC0 %h expected %h", tag, data[7:0], local0[7:0]));
    for (int k = 1; k <= LAST_PORT; k++) begin
      if (f.got[k]) begin
        logic [39:0] tk;
        logic [39:0] localk;
        logic [39:0] span;
        longint d;
        logic [31:0] loop;
        bit matched;
        tk = 40'(conv_ts({32'b0, f.rawk[k]}, f.codek[k], f.gbek[k]));
        localk = tk - 40'({f.offset, 8'h00});
        span = tk - t0[39:0];
        d = longint'(span) - longint'(fwd[k]);
        if (d > 64'sh7FFF_FFFF) loop = 32'h7FFF_FFFF;
        else if (d < -64'sh8000_0000) loop = 32'h8000_0000;
        else loop = 32'(d);
        valid[k] = 1'b1;
        speed[k] = f.gbek[k];
        matched = !TAGS_BUILT || {f.gbek[k], f.gbe0} == fwd_tag[k];
        mismatch[k] = !matched;
        reg_read(12'(REG_RX1 + 4 * (k - 1)), data, hit);
        check(data == localk[39:8], $sformatf("%s RX%0d %h expected %h", tag, k, data, localk[39:8]
              ));
        reg_read(REG_RX_FRAC, data, hit);
        check(data[8*k+:8] == localk[7:0], $sformatf(
              "%s RX_FRAC%0d %h expected %h", tag, k, data[8*k+:8], localk[7:0]));
        if (LOOP_DIFF_EN) begin
          // A tag that differs from the speeds leaves LOOP as it was
          if (!matched) loop = loop_seen[k];
          reg_read(12'(REG_LOOP1 + 4 * (k - 1)), data, hit);
          check(data == loop, $sformatf("%s LOOP%0d %h expected %h", tag, k, data, loop));
          reg_read(REG_RX_STATUS, data, hit);
          check(data[12+k] == (matched && loop != 32'(d)), $sformatf("%s LOOP_RANGE%0d", tag, k));
        end
      end
    end
    reg_read(REG_RX_STATUS, data, hit);
    check(data[0] == 1'b1, $sformatf("%s DONE set", tag));
    check(data[1] == expect_invalid, $sformatf("%s INVALID is %0d", tag, data[1]));
    check(data[11:8] == valid, $sformatf("%s VALID %b expected %b", tag, data[11:8], valid));
    check(data[19:16] == speed, $sformatf("%s SPEED %b expected %b", tag, data[19:16], speed));
    check(data[23:21] == mismatch, $sformatf(
          "%s TAG_MISMATCH %b expected %b", tag, data[23:21], mismatch));
    check(data[4] == snap_range, $sformatf("%s CODE_RANGE %b expected %b", tag, data[4], snap_range
          ));
    check(data[27:24] == snap_changed, $sformatf(
          "%s SPEED_CHANGED %b expected %b", tag, data[27:24], snap_changed));
    check(data[31:28] == '0 && data[20] == 1'b0 && data[7:5] == '0, $sformatf(
          "%s reserved RX_STATUS bits %h", tag, data));
    reg_read(REG_RX_ARM, data, hit);
    check(data[0] == 1'b0, $sformatf("%s ARMED clear after completion", tag));

    // Clear the sticky gigabit bits for the next measurement
    reg_write(REG_RX_STATUS, 32'h0FE0_0010, 1'b0);
    refresh_loops();
  endtask

  // Read back the LOOP registers that a mismatched tag must leave alone
  task automatic refresh_loops();
    logic [31:0] data;
    bit hit;
    for (int k = 1; k <= 3; k++) begin
      reg_read(12'(REG_LOOP1 + 4 * (k - 1)), data, hit);
      loop_seen[k] = data;
    end
  endtask

  // Write FWD_SPEED and keep the tags it should hold
  task automatic write_tags(input logic [5:0] bits);
    logic [31:0] data;
    bit hit;
    reg_write(REG_FWD_SPEED, 32'hFFFF_FFC0 | 32'(bits), 1'b0);
    for (int k = 1; k <= 3; k++) begin
      fwd_tag[k] = (TAGS_BUILT && k < NUM_PORTS) ? bits[2*k-2+:2] : 2'b00;
    end
    reg_read(REG_FWD_SPEED, data, hit);
    check(hit && data == {26'b0, fwd_tag[3], fwd_tag[2], fwd_tag[1]}, $sformatf(
          "FWD_SPEED reads %h after writing %h", data, bits));
  endtask

  task automatic set_returns(input int r1, input int r2, input int r3);
    ret[1] = r1;
    ret[2] = r2;
    ret[3] = r3;
  endtask

  // Test sequence
  initial begin
    logic [31:0] data;
    bit hit;
    frame_t measured;
    int irq_before;

    sof_valid = '0;
    sof_gbe = '0;
    sof_phase = '0;
    reg_req = '0;
    fwd_tag = '{default: '0};
    loop_seen = '{default: '0};
    port_gbe = '{default: 0};
    sys_time = '{ns: 64'h0000_0012_3456_7000, frac: 32'h1234_5678};
    step = 1'b0;
    delay = 32'h0000_1234;
    offset = 64'hFFFF_FFF0_0000_1000;
    for (int k = 1; k <= 3; k++) fwd[k] = '0;
    $display("tb_port_latch: NUM_PORTS=%0d LOOP_DIFF_EN=%0d GBE_EN=%0d", NUM_PORTS, LOOP_DIFF_EN,
             GBE_EN);

    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Registers after reset, read in the first clock after reset
    reg_read(REG_RX_STATUS, data, hit);
    check(hit && data == 32'h0, "RX_STATUS zero after reset");
    reg_read(12'h12C, data, hit);
    check(!hit && data == 0, "0x12C unmapped");
    reg_read(REG_FWD_SPEED, data, hit);
    check(hit && data == 32'h0, "FWD_SPEED mapped and zero after reset");

    // Forwarding constants
    $display("test: forwarding constants");
    reg_write(REG_FWD1, 32'h0000_1280, 1'b0);
    reg_write(REG_FWD2, 32'h0000_0A00, 1'b0);
    reg_write(REG_FWD3, 32'h0001_0000, 1'b0);
    for (int k = 1; k <= 3; k++) begin
      reg_read(12'(REG_FWD1 + 4 * (k - 1)), data, hit);
      fwd[k] = (k < NUM_PORTS && LOOP_DIFF_EN) ? (k == 1 ? 32'h1280 : k == 2 ? 32'h0A00 : 32'h1_0000) : 0;
      check(hit && data == fwd[k], $sformatf("FWD%0d reads %h expected %h", k, data, fwd[k]));
    end

    // Datagram arm, short loop before the arm, long loop after it, port 3 silent
    $display("test: datagram arm with loops before and after the arm byte");
    set_returns(20, 150, 100000);
    run_frame(300, 0, 0);
    set_returns(25, 180, 100000);
    irq_before = irq_count;
    run_frame(400, 1, 60);
    measured = cur;
    reg_read(REG_RX_ARM, data, hit);
    check(data[0] == (NUM_PORTS > 3), "ARMED while port 3 may still return");
    set_returns(30, 190, 100000);
    run_frame(300, 0, 0);
    check_meas(measured, "dg-arm");
    check(irq_count == irq_before + 1, $sformatf(
          "one rx_done pulse, saw %0d", irq_count - irq_before));

    // Host arm while a frame is in flight takes the next frame
    $display("test: host arm with a frame in flight");
    set_returns(500, 700, 100000);
    irq_before = irq_count;
    run_frame(1000, 2, 100);
    reg_read(REG_RX_ARM, data, hit);
    check(data[1:0] == 2'b10, $sformatf("host arm pending, RX_ARM %b", data[1:0]));
    set_returns(400, 600, 900);
    run_frame(1000, 0, 0);
    measured = cur;
    set_returns(100000, 100000, 100000);
    run_frame(200, 0, 0);
    check_meas(measured, "host-arm");
    check(irq_count == irq_before + 1, "one rx_done pulse for the host arm");

    // 32-bit wrap between port 0 and the ports
    $display("test: 32-bit wrap between captures");
    @(negedge i_clk);
    load_ns  = {sys_time.ns[63:32] + 32'd5, 32'hFFFF_FF00};
    load_now = 1'b1;
    @(negedge i_clk);
    load_now = 1'b0;
    set_returns(150, 200, 260);
    run_frame(400, 1, 80);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "wrap");

    // Saturated loop difference
    $display("test: loop difference out of range");
    reg_write(REG_FWD1, 32'hFFFF_FF00, 1'b0);
    fwd[1] = (NUM_PORTS > 1 && LOOP_DIFF_EN) ? 32'hFFFF_FF00 : 0;
    set_returns(40, 100000, 100000);
    run_frame(300, 1, 60);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "saturate");
    reg_write(REG_FWD1, 32'h0000_1280, 1'b0);
    fwd[1] = (NUM_PORTS > 1 && LOOP_DIFF_EN) ? 32'h1280 : 0;

    // Step between the port-0 start of frame and a port capture
    $display("test: step inside and outside a measurement");
    step_delta = 72'd1000;
    set_returns(100, 120, 140);
    run_frame(400, 1, 60, 70);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "step-inside", NUM_PORTS > 1);
    reg_write(REG_RX_STATUS, 32'h0000_0003, 1'b0);
    reg_read(REG_RX_STATUS, data, hit);
    check(data[1:0] == 2'b00, "DONE and INVALID clear by writing one");
    set_returns(100, 120, 140);
    run_frame(400, 1, 60, 350);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "step-after");

    // Repeated datagram arm bytes in one frame act once
    $display("test: repeated arm bytes");
    irq_before = irq_count;
    set_returns(30, 50, 70);
    run_frame(300, 1, 60, -1, 1'b1);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "double-arm");
    check(irq_count == irq_before + 1, "double arm gives one pulse");

    // Port capture while its conversion waits for the grant
    // Port 2 is converted first, so the round robin serves the next frame job
    // before the held port-1 job, and t0 of the next frame arrives before it.
    $display("test: port slot busy");
    if (NUM_PORTS > 1) begin
      reg_write(REG_RX_STATUS, 32'hF, 1'b0);
      set_returns(200, 100, 100000);
      fork
        run_frame(300, 1, 60);
        begin
          repeat (199) @(negedge i_clk);
          grant_hold = 1;
        end
      join
      measured = cur;
      set_returns(5, 100000, 100000);
      fork
        run_frame(300, 0, 0);
        begin
          repeat (40) @(negedge i_clk);
          grant_hold = 0;
        end
      join
      check_meas(measured, "busy-slot");
      reg_read(REG_RX_STATUS, data, hit);
      check(data[2] == 1'b1, "OVERRUN after a capture into a busy slot");
      check(data[0] == 1'b1, "measurement with a busy slot completes");
      reg_write(REG_RX_STATUS, 32'h4, 1'b0);
      reg_read(REG_RX_STATUS, data, hit);
      check(data[3:0] == 4'b0001, $sformatf(
            "writing one clears OVERRUN alone, RX_STATUS %b", data[3:0]));
    end

    // Host arm while a measurement waits for a silent port
    $display("test: host arm at the start of frame that closes a measurement");
    irq_before = irq_count;
    set_returns(30, 40, 100000);
    run_frame(300, 1, 60, -1, 1'b0, -1, 120);
    set_returns(50, 60, 70);
    run_frame(300, 0, 0);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "host-arm-at-close");
    check(irq_count == irq_before + 2, "two pulses for two measurements");

    // Host arm with a loop that returns before the frame conversion ends
    $display("test: host arm with a very short loop");
    set_returns(100000, 100000, 100000);
    run_frame(300, 2, 100);
    set_returns(2, 3, 4);
    fork
      run_frame(300, 0, 0);
      begin
        grant_hold = 1;
        repeat (12) @(negedge i_clk);
        grant_hold = 0;
      end
    join
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "short-loop");

    // Datagram arm in the clock of the port-0 start of frame arms the new frame
    $display("test: datagram arm with the start of frame");
    irq_before = irq_count;
    set_returns(30, 60, 90);
    run_frame(300, 1, 0);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "arm-at-sof");
    check(irq_count == irq_before + 1, "one pulse for the arm at the start of frame");

`ifdef ODC_SPACING_ERRORS
    // Port-0 start of frame while the frame is converted, with the spacing assertion off
    $display("test: port-0 start of frame during the frame conversion");
    $assertoff(0, dut.a_sof0_spacing);
    reg_write(REG_RX_STATUS, 32'hF, 1'b0);
    grant_hold = 1;
    set_returns(50, 70, 90);
    fork
      run_frame(300, 1, 60, -1, 1'b0, 3);
      begin
        repeat (10) @(negedge i_clk);
        grant_hold = 0;
      end
    join
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "sof0-overrun");
    reg_read(REG_RX_STATUS, data, hit);
    check(data[2] == 1'b1, "OVERRUN after a port-0 start of frame during the conversion");

    // Datagram arm while the previous measurement still converts
    if (NUM_PORTS > 1) begin
      $display("test: datagram arm lost");
      reg_write(REG_RX_STATUS, 32'hF, 1'b0);
      set_returns(299, 100000, 100000);
      fork
        run_frame(300, 1, 60);
        begin
          repeat (298) @(negedge i_clk);
          grant_hold = 1;
        end
      join
      set_returns(100000, 100000, 100000);
      fork
        run_frame(300, 1, 5);
        begin
          repeat (30) @(negedge i_clk);
          grant_hold = 0;
        end
      join
      reg_read(REG_RX_STATUS, data, hit);
      check(data[3] == 1'b1, "ARM_LOST after an arm during the previous conversion");
      check(data[0] == 1'b1 && data[9] == 1'b1, "the earlier measurement completes with port 1");

      // Same again with the arm in the clock of the next port-0 start of frame
      $display("test: datagram arm lost in the clock of a start of frame");
      reg_write(REG_RX_STATUS, 32'hF, 1'b0);
      set_returns(299, 100000, 100000);
      fork
        run_frame(300, 1, 60);
        begin
          repeat (298) @(negedge i_clk);
          grant_hold = 1;
        end
      join
      set_returns(100000, 100000, 100000);
      fork
        run_frame(300, 1, 0);
        begin
          repeat (30) @(negedge i_clk);
          grant_hold = 0;
        end
      join
      reg_read(REG_RX_STATUS, data, hit);
      check(data[3] == 1'b1, "ARM_LOST after an arm at the start of frame during the conversion");
      check(data[0] == 1'b1 && data[9] == 1'b1, "the earlier measurement completes with port 1");
      reg_read(REG_RX_ARM, data, hit);
      check(data[1:0] == 2'b00, "no measurement started by the lost arm");
    end

    // Port-0 start of frame in the clock of the previous frame's last result
    if (NUM_PORTS > 1) begin
      $display("test: port-0 start of frame at the last frame result, port capture waiting");
      reg_write(REG_RX_STATUS, 32'hF, 1'b0);
      reg_write(REG_RX_ARM, 32'h1, 1'b0);
      cur = '{default: '0};
      cur.offset = offset;
      grant_hold = 1;
      @(negedge i_clk);
      sof_valid[0] = 1'b1;
      sof_phase[0] = 4'($urandom_range(0, 15));
      cur.raw0 = {sys_time.ns, sys_time.frac[31:24]};
      cur.code0 = sof_phase[0];
      @(negedge i_clk);
      sof_valid = '0;
      sof_valid[1] = 1'b1;
      sof_phase[1] = 4'($urandom_range(0, 15));
      cur.rawk[1] = {sys_time.ns[31:0], sys_time.frac[31:24]};
      cur.codek[1] = sof_phase[1];
      cur.got[1] = 1'b1;
      @(negedge i_clk);
      sof_valid  = '0;
      grant_hold = 0;
      while (!(seq_res.valid && seq_res.job == JOB_FRAME && seq_res.last)) @(negedge i_clk);
      sof_valid[0] = 1'b1;
      @(negedge i_clk);
      sof_valid = '0;
      repeat (60) @(negedge i_clk);
      check_meas(cur, "sof0-at-last-result");
      repeat (100) @(negedge i_clk);
    end
    $asserton(0, dut.a_sof0_spacing);
`endif

    // Every port at 1 Gb/s with matching tags
    $display("test: gigabit ports with matching tags");
    write_tags(6'b11_11_11);
    speed_mode = 1;
    set_returns(60, 90, 130);
    run_frame(300, 1, 50);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "gbe-all");

    // Mixed speeds, first with the tags of the pairs, then with stale tags
    $display("test: mixed speeds with matching and stale tags");
    port_gbe   = '{1'b1, 1'b0, 1'b1, 1'b0};
    speed_mode = 3;
    write_tags(6'b01_11_01);
    set_returns(45, 70, 95);
    run_frame(300, 1, 50);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "mixed-match");
    write_tags(6'b10_00_11);
    set_returns(45, 70, 95);
    run_frame(300, 1, 50);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "mixed-stale");

    // Codes past the last tap at both speeds
    $display("test: codes 30 and 31");
    for (int code = 30; code <= 31; code++) begin
      for (int gbe = 0; gbe <= 1; gbe++) begin
        speed_mode = gbe;
        write_tags(gbe ? 6'b11_11_11 : 6'b00_00_00);
        force_code = code;
        set_returns(35, 55, 75);
        run_frame(300, 1, 50);
        measured   = cur;
        force_code = -1;
        run_frame(100, 0, 0);
        check_meas(measured, $sformatf("code-%0d-gbe-%0d", code, gbe));
      end
    end

    // Speed changes between frames, the first after reset only recorded
    $display("test: speed changes");
    irq_before = speed_irqs;
    speed_mode = 0;
    set_returns(40, 60, 80);
    run_frame(200, 0, 0);
    speed_mode = 1;
    run_frame(200, 0, 0);
    speed_mode = 0;
    write_tags(6'b00_00_00);
    run_frame(200, 1, 50);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "speed-change");
    reg_read(REG_RX_STATUS, data, hit);
    check(data[27:24] == '0, "SPEED_CHANGED clear by writing one");
    check(speed_irqs > irq_before == GBE_EN, $sformatf(
          "%0d speed interrupts with GBE_EN=%0d", speed_irqs - irq_before, GBE_EN));
    port_gbe   = '{1'b0, 1'b1, 1'b1, 1'b0};
    speed_mode = 3;
    run_frame(200, 0, 0);
    run_frame(100, 0, 0);
    reg_read(REG_RX_STATUS, data, hit);
    check(data[27:24] == snap_changed, $sformatf(
          "SPEED_CHANGED %b after a change on ports 1 and 2, expected %b", data[27:24], snap_changed
          ));
    check(snap_changed == (GBE_EN ? 4'(6 & ((1 << NUM_PORTS) - 1)) : 4'b0000), $sformatf(
          "model SPEED_CHANGED %b", snap_changed));
    reg_write(REG_RX_STATUS, 32'h0F00_0010, 1'b0);
    speed_mode = 0;
    run_frame(100, 0, 0);

    // Random frames against the model
    $display("test: random measurements");
    speed_mode = 2;
    for (int n = 0; n < 40; n++) begin
      int kind;
      int len;
      write_tags(6'($urandom()));
      len = $urandom_range(300, 900);
      set_returns($urandom_range(1, len + 200), $urandom_range(1, len + 200), $urandom_range(
                  1, len + 200));
      kind = $urandom_range(1, 2);
      if (kind == 1) begin
        run_frame(len, 1, $urandom_range(45, len - 10));
        measured = cur;
      end else begin
        run_frame(len, 2, $urandom_range(5, len - 10));
        set_returns($urandom_range(1, len + 200), $urandom_range(1, len + 200), $urandom_range(
                    1, len + 200));
        run_frame(len, 0, 0);
        measured = cur;
      end
      set_returns(100000, 100000, 100000);
      run_frame(100, 0, 0);
      check_meas(measured, $sformatf("random %0d", n));
    end
    speed_mode = 0;
    $display("tb_port_latch: %0d speed interrupts, %0d wrong", speed_irqs, speed_irq_errors);
    check(speed_irq_errors == 0, "speed interrupt follows the model in every clock");

    // Reset in mid-measurement, then a write and a start of frame in the first clock after it
    $display("test: reset in mid-measurement");
    set_returns(30, 100000, 100000);
    fork
      run_frame(300, 1, 60);
      begin
        repeat (100) @(negedge i_clk);
        i_rst_n = 1'b0;
        repeat (3) @(negedge i_clk);
        i_rst_n = 1'b1;
      end
    join
    reg_read(REG_RX_STATUS, data, hit);
    check(data == 32'h0, "RX_STATUS zero after reset");
    reg_read(REG_RX0_LO, data, hit);
    check(data == 32'h0, "RX0 zero after reset");
    reg_read(REG_FWD1, data, hit);
    check(data == 32'h0, "FWD1 back to its default");
    reg_read(REG_FWD_SPEED, data, hit);
    check(data == 32'h0, "FWD_SPEED zero after reset");
    fwd[2] = '0;
    fwd[3] = '0;
    fwd_tag = '{default: '0};
    loop_seen = '{default: '0};
    reg_read(REG_RX_ARM, data, hit);
    check(data == 32'h0, "no arm after reset");
    @(negedge i_clk);
    i_rst_n = 1'b0;
    @(negedge i_clk);
    i_rst_n = 1'b1;
    reg_req.wr = 1'b1;
    reg_req.addr = REG_FWD1[11:2];
    reg_req.wdata = 64'h0000_0000_0000_1280;
    reg_req.wstrb = 8'h0F;
    @(negedge i_clk);
    reg_req = '0;
    reg_read(REG_FWD1, data, hit);
    check(data == fwd[1], "write in the first clock after reset lands");
    set_returns(40, 60, 80);
    run_frame(200, 1, 60);
    measured = cur;
    run_frame(100, 0, 0);
    check_meas(measured, "after-reset");

    $display("tb_port_latch: jobs frame %0d port1 %0d port2 %0d port3 %0d", job_count[JOB_FRAME],
             job_count[JOB_PORT1], job_count[JOB_PORT2], job_count[JOB_PORT3]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_port_latch failed");
    $finish;
  end

endmodule
