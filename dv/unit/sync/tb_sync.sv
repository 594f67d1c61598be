// SYNC generator unit testbench

`timescale 1ns / 1ps

module tb_sync;
  import odc_pkg::*;

  // Build parameters, the same names as the top level
  parameter int NUM_PORTS = 4;
  parameter bit SYNC1_EN = 1'b1;
  parameter int NUM_LATCH = 2;
  parameter bit FINE_EN = 1'b1;
  parameter bit HOLDOVER_EN = 1'b1;
  parameter bit LOOP_DIFF_EN = 1'b1;
  parameter bit GBE_EN = 1'b1;
  parameter bit RING_EN = 1'b1;
  parameter bit PTP_EN = 1'b1;

  localparam int MAX_CYCLES = 6_000_000;
  localparam longint UNIT = 64'h100_0000;  // 2^-8 ns in 2^-32 ns
  localparam int STEP = 30;
  localparam int GUARD_NS = SYNC_GUARD_NS;
  localparam int MODE_CYCLIC = 0;
  localparam int MODE_SINGLE = 1;
  localparam int MODE_ACK = 2;

  typedef logic [95:0] t96_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  systime_t           sys_time;
  logic               time_step;
  logic signed [31:0] trim = '0;
  reg_req_t           reg_req;
  reg_rsp_t           reg_rsp;
  logic        [ 1:0] seq_req;
  logic        [ 1:0] seq_gnt = '0;
  seq_opnd_t   [ 1:0] seq_opnd;
  seq_res_t           seq_res;
  logic               sync0;
  logic        [ 3:0] sync0_fine;
  logic               sync1;
  logic        [ 3:0] sync1_fine;
  logic               irq_sync0;
  logic               irq_sync1;
  logic               irq_err;
  logic               irq_overrun;

  longint             cycle = 0;
  int                 errors = 0;
  int                 checks = 0;
  int                 passed = 0;
  int                 failed = 0;
  int                 irq_sync0_count = 0;
  int                 irq_err_count = 0;
  int                 irq_overrun_count = 0;

  // Steps of the time model. Only the test thread writes the step sum and
  // count, and with nonblocking assignments, so a step requested in the
  // clock after an edge lands at that edge in every simulator.
  t96_t               step_sum = '0;
  int                 step_count = 0;
  int                 step_taken = 0;

  // Events of this cycle for the reference
  bit                 ev_ack0 = 1'b0;
  bit                 ev_ack1 = 1'b0;
  bit                 ev_stop = 1'b0;
  bit                 ev_stop1 = 1'b0;
  bit                 ev_update = 1'b0;

  odc_sync #(
      .SYNC1_EN(SYNC1_EN),
      .FINE_EN (FINE_EN)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time       (sys_time),
      .i_step       (time_step),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp),
      .o_seq_req    (seq_req),
      .i_seq_gnt    (seq_gnt),
      .o_seq_opnd   (seq_opnd),
      .i_seq_res    (seq_res),
      .o_sync0      (sync0),
      .o_sync0_fine (sync0_fine),
      .o_sync1      (sync1),
      .o_sync1_fine (sync1_fine),
      .o_irq_sync0  (irq_sync0),
      .o_irq_sync1  (irq_sync1),
      .o_irq_err    (irq_err),
      .o_irq_overrun(irq_overrun)
  );

  always #1 clk = ~clk;

  // Fail with a message
  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic void check(bit cond, string msg);
    checks++;
    if (!cond) fail(msg);
  endfunction

  //--------------------------------------------------------------------------
  // Reference of one output, from the edge rules of the specification
  //--------------------------------------------------------------------------
  class sync_ref;
    string   name;
    bit      fine;
    bit      active;
    int      mode;
    longint  cycle_ns;
    longint  width_ns;
    longint  next_cycle_ns;
    bit      update_pending;
    longint  rise_q         [$];
    bit      fall_armed;
    longint  fall_ns;
    bit      high;
    int      err_rise;
    int      err_fall;
    bit      level;
    longint  exp_edge       [$];
    bit      exp_level      [$];
    int      exp_code       [$];
    longint  exp_stage      [$];
    int      exp_err        [$];
    bit      exp_fall       [$];
    int      rises;
    int      falls;
    int      overruns;
    int      lates;
    int      last_floor;
    longint  rise_real      [$];
    // Divider for a follower
    sync_ref follower;
    longint  shift_ns;
    int      div;
    int      index;
    bit      restart;

    function new(string name, bit fine);
      this.name = name;
      this.fine = fine;
      clear();
    endfunction

    function void clear();
      active = 0;
      rise_q.delete();
      fall_armed = 0;
      high = 0;
      level = 0;
      exp_edge.delete();
      exp_level.delete();
      exp_code.delete();
      exp_stage.delete();
      exp_err.delete();
      exp_fall.delete();
      update_pending = 0;
      err_rise = 0;
      err_fall = 0;
      rises = 0;
      falls = 0;
      overruns = 0;
      lates = 0;
      last_floor = 0;
      rise_real.delete();
    endfunction

    function void start(longint start_ns, int mode, longint cycle_ns, longint width_ns);
      this.active = 1;
      this.mode = mode;
      this.cycle_ns = cycle_ns;
      this.width_ns = width_ns;
      this.err_rise = 0;
      this.err_fall = 0;
      this.index = 0;
      this.restart = 0;
      this.rise_q.push_back(start_ns);
      feed(start_ns);
    endfunction

    // Hand a new SYNC0 target to the follower
    function void feed(longint target_ns);
      int this_index;
      if (follower == null) return;
      this_index = restart ? 0 : index;
      restart = 0;
      index = (this_index + 1 >= div) ? 0 : this_index + 1;
      if (this_index == 0 && follower.active) follower.rise_q.push_back(target_ns + shift_ns);
    endfunction

    // Check the output that changed at the edge ending the previous cycle
    function void observe(longint k, bit out, logic [3:0] code);
      if (exp_edge.size() > 0 && exp_edge[0] == k - 1) begin
        checks++;
        if (out !== exp_level[0] || code !== 4'(exp_code[0]))
          fail($sformatf(
               "%s: edge %0d expected level %0d code %0d, got %0d code %0d",
               name,
               k - 1,
               exp_level[0],
               exp_code[0],
               out,
               code
               ));
        level = exp_level[0];
        if (exp_level[0]) begin
          rises++;
          rise_real.push_back((k - 1) * 480 + STEP * exp_code[0]);
        end else begin
          falls++;
        end
        void'(exp_edge.pop_front());
        void'(exp_level.pop_front());
        void'(exp_code.pop_front());
        void'(exp_stage.pop_front());
        void'(exp_err.pop_front());
        void'(exp_fall.pop_front());
      end else begin
        if (out !== level || code !== 4'h0)
          fail($sformatf(
               "%s: unexpected change at edge %0d to %0d code %0d (level %0d)",
               name,
               k - 1,
               out,
               code,
               level
               ));
      end
    endfunction

    // Commit the placement error in the placement clock
    function void commit_errors(longint k);
      for (int i = 0; i < exp_stage.size(); i++) begin
        if (exp_stage[i] == k && exp_err[i] != 999) begin
          if (exp_fall[i]) err_fall = exp_err[i];
          else err_rise = exp_err[i];
          exp_err[i] = 999;
        end
      end
    endfunction

    function void schedule(longint edge_k, bit lvl, int code, longint stage_k, int err,
                           bit is_fall);
      exp_edge.push_back(edge_k);
      exp_level.push_back(lvl);
      exp_code.push_back(code);
      exp_stage.push_back(stage_k);
      exp_err.push_back(err);
      exp_fall.push_back(is_fall);
    endfunction

    // Drop everything that has not reached the output, low at this edge
    function void kill(longint k);
      bit scheduled_high;
      scheduled_high = level;
      while (exp_edge.size() > 0 && exp_edge[exp_edge.size()-1] >= k) begin
        if (exp_stage[exp_edge.size()-1] < k && exp_err[exp_edge.size()-1] != 999) begin
          if (exp_fall[exp_edge.size()-1]) err_fall = exp_err[exp_edge.size()-1];
          else err_rise = exp_err[exp_edge.size()-1];
        end
        void'(exp_edge.pop_back());
        void'(exp_level.pop_back());
        void'(exp_code.pop_back());
        void'(exp_stage.pop_back());
        void'(exp_err.pop_back());
        void'(exp_fall.pop_back());
      end
      if (scheduled_high) schedule(k, 0, 0, k, 999, 1);
      fall_armed = 0;
      high = 0;
    endfunction

    function void stop(longint k);
      kill(k);
      active = 0;
      rise_q.delete();
    endfunction

    function void ack(longint k);
      if (mode == MODE_ACK && level && exp_edge.size() == 0) begin
        schedule(k, 0, 0, k, 999, 1);
        high = 0;
      end
    endfunction

    // A step: kill, then check the pending target from the new time
    function void step(longint k, t96_t now);
      kill(k);
      if (!active) return;
      if (rise_q.size() == 0) begin
        if (mode == MODE_SINGLE || follower == null && name != "SYNC0") begin
          if (mode == MODE_SINGLE) active = 0;
        end
        return;
      end
      if ((t96_t'(rise_q[0]) << 32) < now + (t96_t'(GUARD_NS + 40) << 32)) begin
        lates++;
        active = 0;
        rise_q.delete();
      end
    endfunction

    // Compare in cycle k with the time of that cycle
    function void evaluate(longint k, t96_t now);
      t96_t   target;
      bit     is_fall;
      bit     hit;
      longint pos;
      int     g;
      int     q;
      int     e;
      bit     up;
      int     idx;
      int     err_new;
      longint edge_k;
      int     code;

      commit_errors(k);
      if (!active && !fall_armed) return;
      if (fall_armed) begin
        target  = t96_t'(fall_ns) << 32;
        is_fall = 1;
      end else if (rise_q.size() > 0) begin
        target  = t96_t'(rise_q[0]) << 32;
        is_fall = 0;
      end else begin
        return;
      end

      if (fine) hit = now > target - t96_t'(960) * UNIT;
      else hit = now >= target;
      if (!hit) return;

      // Place the edge
      if (fine) begin
        pos = longint'((target - now) >> 24) - 450;
        if (pos < 29 || pos > 509) fail($sformatf("%s: position %0d out of range", name, pos));
        g = int'(pos / 30);
        q = int'(pos - 30 * g);
        e = is_fall ? err_fall : err_rise;
        up = (g == 0) || (e + q > 15);
        idx = g - 1 + int'(up);
        err_new = up ? 30 - q : -q;
        edge_k = (idx == 16) ? k + 2 : k + 1;
        code = (idx == 16) ? 0 : idx;
        if (g == 16 && !up) last_floor++;
      end else begin
        err_new = 999;
        edge_k = k;
        code = 0;
      end

      if (is_fall) begin
        fall_armed = 0;
        high = 0;
        schedule(edge_k, 0, code, k + 1, err_new, 1);
        if (mode == MODE_SINGLE) active = 0;
      end else begin
        longint fired;
        fired = rise_q.pop_front();
        if (high) begin
          overruns++;
        end else begin
          high = 1;
          schedule(edge_k, 1, code, k + 1, err_new, 0);
          if (mode != MODE_ACK) begin
            fall_armed = 1;
            fall_ns = fired + width_ns;
          end
        end
        if (mode != MODE_SINGLE && name == "SYNC0") begin
          if (update_pending) begin
            cycle_ns = next_cycle_ns;
            update_pending = 0;
            restart = 1;
          end
          rise_q.push_back(fired + cycle_ns);
          feed(fired + cycle_ns);
        end
      end
    endfunction
  endclass

  sync_ref ref0;
  sync_ref ref1;

  //--------------------------------------------------------------------------
  // Time base model
  //--------------------------------------------------------------------------
  t96_t time_count;
  t96_t time_now;

  // Start at 1000 ns after reset, whatever steps came before
  always @(posedge clk) begin
    if (!rst_n) begin
      time_count <= (t96_t'(64'd1000) << 32) - step_sum;
    end else begin
      time_count <= time_count + t96_t'({1'b1, 32'hE000_0000 + trim});
    end
  end

  // Strobe each step for one clock
  always @(posedge clk) begin
    step_taken <= step_count;
  end

  assign time_now  = time_count + step_sum;
  assign time_step = step_count != step_taken;

  // Step the time at the edge that ended the last wait of the test
  task automatic step_time(longint delta_ns);
    step_sum   <= step_sum + (t96_t'(delta_ns) << 32);
    step_count <= step_count + 1;
  endtask

  assign sys_time.ns   = time_now[95:32];
  assign sys_time.frac = time_now[31:0];

  always @(posedge clk) cycle <= cycle + 1;

  //--------------------------------------------------------------------------
  // Sequencer stand-in, following the job table
  //--------------------------------------------------------------------------
  typedef struct {
    longint   at;
    int       job;
    int       sel;
    ts_t      value;
    bit [1:0] flag;
  } result_t;

  result_t res_q    [$];
  bit      job_busy [2] = '{0, 0};
  int      gnt_wait [2] = '{0, 0};
  int      job_count[2] = '{0, 0};

  // Steering for directed tests. With steer_on every request is granted at
  // once, a job of a source in quick_job returns its results one, two and
  // three clocks after the grant, and no SYNC0 (SYNC1) result issues before
  // clock hold0_until (hold1_until). The grant clock and operands of each
  // source's last job are kept.
  bit        steer_on = 1'b0;
  bit        quick_job       [2] = '{0, 0};
  longint    hold0_until = 0;
  longint    hold1_until = 0;
  longint    gnt_clock       [2] = '{-1, -1};
  seq_opnd_t gnt_opnd        [2];

  function automatic void run_job(int j, seq_opnd_t op);
    ts_t T;
    ts_t E;
    ts_t R;
    bit  late;
    bit  win;
    int  l0;
    int  l1;
    int  l2;
    T    = op.mode[0] ? op.a : op.a + op.b;
    E    = T + op.c;
    R    = T - op.d;
    late = $signed(R) < $signed(ts_t'(GUARD_NS) << 8);
    win  = !late && ($signed(R) < $signed(ts_t'(1) << (SYNC_WINDOW_NS_W - 1 + 8)));
    l0   = $urandom_range(1, 12);
    l1   = l0 + $urandom_range(1, 10);
    l2   = l1 + $urandom_range(1, 10);
    if (steer_on && quick_job[j]) begin
      l0 = 1;
      l1 = 2;
      l2 = 3;
    end
    gnt_clock[j] = cycle;
    gnt_opnd[j]  = op;
    res_q.push_back('{cycle + l0, j, 0, T, 2'b00});
    res_q.push_back('{cycle + l1, j, 1, E, 2'b00});
    res_q.push_back('{cycle + l2, j, 2, R, {win, late}});
    job_count[j]++;
  endfunction

  // Operand hold check of the stand-in. A source holds every operand bit that
  // a SYNC job reads from its request to its grant, and d on to the job's
  // last result. A SYNC_CTRL write in that time can load or stop the output,
  // whose result is then ignored, so that job is skipped. Each clock edge
  // compares the values of the clock that it ends.
  typedef enum int {
    OPND_IDLE,
    OPND_WAIT,
    OPND_JOB
  } opnd_state_e;

  opnd_state_e opnd_state  [2] = '{OPND_IDLE, OPND_IDLE};
  seq_opnd_t   opnd_req    [2];
  bit          opnd_skip   [2] = '{0, 0};
  int          opnd_checked[2] = '{0, 0};
  int          opnd_skipped[2] = '{0, 0};

  function automatic bit sync_fields_equal(seq_opnd_t x, seq_opnd_t y);
    return x.a == y.a && x.b[39:0] == y.b[39:0] && x.c[31:0] == y.c[31:0] && x.d == y.d
        && x.mode[0] == y.mode[0];
  endfunction

  function automatic void check_operands();
    bit ctrl_write;
    ctrl_write = reg_req.wr && !reg_req.dg && (reg_req.addr == REG_SYNC_CTRL[11:2])
              && reg_req.wstrb[0];
    for (int j = 0; j < 2; j++) begin
      string name;
      name = (j == 0) ? "SYNC0" : "SYNC1";

      // Take the operands in the first clock of a request
      if (seq_req[j] && opnd_state[j] != OPND_WAIT) begin
        if (opnd_state[j] == OPND_JOB) fail($sformatf("%s: request before the last result", name));
        opnd_state[j] = OPND_WAIT;
        opnd_req[j]   = seq_opnd[j];
        opnd_skip[j]  = 1'b0;
      end
      if (opnd_state[j] != OPND_IDLE && ctrl_write) opnd_skip[j] = 1'b1;

      // Compare while the request waits, the grant clock included
      if (opnd_state[j] == OPND_WAIT && !opnd_skip[j]) begin
        checks++;
        if (!sync_fields_equal(seq_opnd[j], opnd_req[j]))
          fail($sformatf(
               "%s: operands changed while the request waits (a %h d %h, requested a %h d %h)",
               name,
               seq_opnd[j].a,
               seq_opnd[j].d,
               opnd_req[j].a,
               opnd_req[j].d
               ));
      end
      if (opnd_state[j] == OPND_WAIT && seq_gnt[j]) begin
        opnd_state[j] = OPND_JOB;
      end else if (opnd_state[j] == OPND_JOB) begin
        // Hold d through the job
        if (!opnd_skip[j]) begin
          checks++;
          if (seq_opnd[j].d != opnd_req[j].d)
            fail($sformatf(
                 "%s: d changed during its job (%h, requested %h)",
                 name,
                 seq_opnd[j].d,
                 opnd_req[j].d
                 ));
        end
        if (seq_res.valid && seq_res.last && (seq_res.job == ((j == 0) ? JOB_SYNC0 : JOB_SYNC1)))
        begin
          if (opnd_skip[j]) opnd_skipped[j]++;
          else opnd_checked[j]++;
          opnd_state[j] = OPND_IDLE;
        end
      end
    end
  endfunction

  // The operand check reads the result bus before this block assigns it,
  // because Verilator reads a packed variable that is assigned in parts by
  // nonblocking assignments at its new value later in the same block.
  always @(posedge clk) begin
    if (rst_n) check_operands();
    seq_gnt <= '0;
    seq_res <= '0;
    if (rst_n) begin
      for (int j = 0; j < 2; j++) begin
        if (seq_gnt[j]) begin
          run_job(j, seq_opnd[j]);
        end else if (seq_req[j] && !job_busy[j]) begin
          if (gnt_wait[j] == 0 || steer_on) begin
            seq_gnt[j]  <= 1'b1;
            job_busy[j] <= 1'b1;
            gnt_wait[j] <= steer_on ? 0 : $urandom_range(0, 6);
          end else begin
            gnt_wait[j] <= gnt_wait[j] - 1;
          end
        end
      end
      // Issue one result per clock, oldest first
      for (int i = 0; i < res_q.size(); i++) begin
        if (res_q[i].at <= cycle &&
            !(steer_on && cycle < ((res_q[i].job == 1) ? hold1_until : hold0_until))) begin
          seq_res.valid <= 1'b1;
          seq_res.job   <= (res_q[i].job == 0) ? JOB_SYNC0 : JOB_SYNC1;
          seq_res.sel   <= 2'(res_q[i].sel);
          seq_res.last  <= (res_q[i].sel == 2);
          seq_res.value <= res_q[i].value;
          seq_res.flag  <= res_q[i].flag;
          if (res_q[i].sel == 2) job_busy[res_q[i].job] <= 1'b0;
          res_q.delete(i);
          break;
        end
      end
    end else begin
      res_q.delete();
      job_busy[0] <= 1'b0;
      job_busy[1] <= 1'b0;
      opnd_state[0] = OPND_IDLE;
      opnd_state[1] = OPND_IDLE;
    end
  end

  // Check the job budget and the request rules
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (res_q[i]) begin
        if (cycle > res_q[i].at + 40) fail("sequencer stand-in exceeded its budget");
      end
    end
  end

  // Clock in which each source's request last rose, and the clock, job and
  // flag of each last result on the bus, recorded while the stand-in is steered
  longint       req_clock [2] = '{-1, -1};
  bit           req_seen  [2] = '{0, 0};
  longint       last_clock[$];
  int           last_job  [$];
  bit     [1:0] last_flag [$];

  always @(negedge clk) begin
    if (rst_n && steer_on) begin
      for (int j = 0; j < 2; j++) begin
        if (seq_req[j] && !req_seen[j]) req_clock[j] = cycle;
        req_seen[j] = seq_req[j];
      end
      if (seq_res.valid && seq_res.last) begin
        last_clock.push_back(cycle);
        last_job.push_back(seq_res.job == JOB_SYNC1);
        last_flag.push_back(seq_res.flag);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Register access
  //--------------------------------------------------------------------------
  initial reg_req = '0;

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    @(posedge clk);
    reg_req       <= '0;
    reg_req.wr    <= 1'b1;
    reg_req.addr  <= addr[11:2];
    reg_req.wdata <= addr[2] ? {data, 32'h0} : {32'h0, data};
    reg_req.wstrb <= addr[2] ? 8'hF0 : 8'h0F;
    ev_ack0       <= (addr == REG_SYNC_CMD) && data[1];
    ev_ack1       <= (addr == REG_SYNC_CMD) && data[2];
    ev_update     <= (addr == REG_SYNC_CMD) && data[0];
    ev_stop       <= (addr == REG_SYNC_CTRL) && !data[0];
    ev_stop1      <= (addr == REG_SYNC_CTRL) && !data[1];
    @(posedge clk);
    reg_req   <= '0;
    ev_ack0   <= 1'b0;
    ev_ack1   <= 1'b0;
    ev_update <= 1'b0;
    ev_stop   <= 1'b0;
    ev_stop1  <= 1'b0;
    @(negedge clk);
  endtask

  // Two writes in consecutive clocks
  task automatic reg_write_pair(logic [11:0] addr0, logic [31:0] data0, logic [11:0] addr1,
                                logic [31:0] data1);
    @(posedge clk);
    reg_req       <= '0;
    reg_req.wr    <= 1'b1;
    reg_req.addr  <= addr0[11:2];
    reg_req.wdata <= addr0[2] ? {data0, 32'h0} : {32'h0, data0};
    reg_req.wstrb <= addr0[2] ? 8'hF0 : 8'h0F;
    @(posedge clk);
    reg_req.addr  <= addr1[11:2];
    reg_req.wdata <= addr1[2] ? {data1, 32'h0} : {32'h0, data1};
    reg_req.wstrb <= addr1[2] ? 8'hF0 : 8'h0F;
    ev_stop       <= (addr1 == REG_SYNC_CTRL) && !data1[0];
    @(posedge clk);
    reg_req <= '0;
    ev_stop <= 1'b0;
    @(negedge clk);
  endtask

  task automatic reg_write64(logic [11:0] addr, logic [63:0] data);
    @(posedge clk);
    reg_req       <= '0;
    reg_req.wr    <= 1'b1;
    reg_req.addr  <= addr[11:2];
    reg_req.wdata <= data;
    reg_req.wstrb <= 8'hFF;
    @(posedge clk);
    reg_req <= '0;
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, output logic hit);
    @(posedge clk);
    reg_req      <= '0;
    reg_req.rd   <= 1'b1;
    reg_req.addr <= addr[11:2];
    @(negedge clk);
    hit  = reg_rsp.hit;
    data = addr[2] ? reg_rsp.rdata[63:32] : reg_rsp.rdata[31:0];
    @(posedge clk);
    reg_req <= '0;
  endtask

  function automatic logic [31:0] status_now();
    return u_dut.status_rdata;
  endfunction

  //--------------------------------------------------------------------------
  // Reference clocking: observe, apply this cycle's events, then compare
  //--------------------------------------------------------------------------
  bit ref_on = 1'b0;

  always @(negedge clk) begin
    if (rst_n && ref_on) begin
      ref0.observe(cycle, sync0, sync0_fine);
      ref1.observe(cycle, sync1, sync1_fine);
      if (ev_ack0) ref0.ack(cycle);
      if (ev_ack1) ref1.ack(cycle);
      if (ev_stop) begin
        ref0.stop(cycle);
        ref1.stop(cycle);
      end else if (ev_stop1) begin
        ref1.stop(cycle);
      end
      if (ev_update && ref0.active) ref0.update_pending = 1;
      if (time_step) begin
        ref0.step(cycle, time_now);
        if (ref1.active) ref1.step(cycle, time_now);
        if (!ref0.active) ref1.stop(cycle);
      end else begin
        ref0.evaluate(cycle, time_now);
        ref1.evaluate(cycle, time_now);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_sync0) irq_sync0_count++;
      if (irq_err) irq_err_count++;
      if (irq_overrun) irq_overrun_count++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // System time of the last SYNC1 edges. An output change seen in clock k was
  // made at E(k-1) and lies at t(k-1) plus its code in fine steps.
  t96_t time_last;
  t96_t sync1_rise_time;
  t96_t sync1_fall_time;
  int   sync1_fall_count = 0;
  logic sync1_last = 1'b0;

  always @(negedge clk) begin
    if (rst_n && sync1 !== sync1_last) begin
      if (sync1) begin
        sync1_rise_time = time_last + t96_t'(STEP * sync1_fine) * UNIT;
      end else begin
        sync1_fall_time = time_last + t96_t'(STEP * sync1_fine) * UNIT;
        sync1_fall_count++;
      end
    end
    sync1_last = sync1;
    time_last  = time_now;
  end

  // Output changes of both outputs, kept while edge_log_on is set, each with
  // the clock in which it is seen and its time as above
  typedef struct {
    bit     level;
    longint clock;
    int     code;
    t96_t   at;
  } edge_t;

  bit    edge_log_on = 1'b0;
  edge_t edges0  [$];
  edge_t edges1  [$];
  t96_t  log_time_prev;
  logic  log_sync0_prev = 1'b0;
  logic  log_sync1_prev = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      // Check that a fine code comes only with a change of its output
      if (sync0_fine != 4'h0 && sync0 === log_sync0_prev)
        fail($sformatf("SYNC0: code %0d in a clock without an edge", sync0_fine));
      if (sync1_fine != 4'h0 && sync1 === log_sync1_prev)
        fail($sformatf("SYNC1: code %0d in a clock without an edge", sync1_fine));
      if (edge_log_on && sync0 !== log_sync0_prev)
        edges0.push_back('{sync0, cycle, int'(sync0_fine),
                         log_time_prev + t96_t'(STEP * sync0_fine) * UNIT});
      if (edge_log_on && sync1 !== log_sync1_prev)
        edges1.push_back('{sync1, cycle, int'(sync1_fine),
                         log_time_prev + t96_t'(STEP * sync1_fine) * UNIT});
    end
    log_sync0_prev = sync0;
    log_sync1_prev = sync1;
    log_time_prev  = time_now;
  end

  //--------------------------------------------------------------------------
  // Test helpers
  //--------------------------------------------------------------------------
  function automatic longint now_ns();
    return longint'(time_now[95:32]);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_ns(longint ns);
    longint end_ns;
    end_ns = now_ns() + ns;
    while (now_ns() < end_ns) @(posedge clk);
  endtask

  task automatic configure(longint start_ns, longint cycle_ns, longint width_ns, longint shift_ns,
                           int div);
    reg_write64(REG_SYNC0_START_LO, 64'(start_ns));
    reg_write(REG_SYNC0_CYCLE, 32'(cycle_ns));
    reg_write(REG_SYNC0_WIDTH, 32'(width_ns));
    reg_write(REG_SYNC1_SHIFT, 32'(shift_ns));
    reg_write(REG_SYNC1_DIV, 32'(div));
  endtask

  // Activate and start the reference in the clock of the write
  task automatic activate(int mode, bit with1, longint start_ns, longint cycle_ns, longint width_ns,
                          longint shift_ns, int div);
    ref0.clear();
    ref1.clear();
    ref0.follower = ref1;
    ref0.shift_ns = shift_ns;
    ref0.div = div;
    ref1.mode = mode;
    ref1.width_ns = width_ns;
    ref1.active = with1 && SYNC1_EN;
    reg_write(REG_SYNC_CTRL, {28'h0, 2'(mode), with1, 1'b1});
    ref0.start(start_ns, mode, cycle_ns, width_ns);
  endtask

  task automatic deactivate();
    reg_write(REG_SYNC_CTRL, 32'h0);
    wait_cycles(60);
  endtask

  task automatic clear_status();
    reg_write(REG_SYNC_STATUS, 32'h0000_3F00);
  endtask

  task automatic begin_test(string name, output int errors_at_start);
    $display("[%0d] test %s", cycle, name);
    errors_at_start = errors;
  endtask

  task automatic end_test(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("[%0d] pass %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s (%0d errors)", cycle, name, errors - errors_at_start);
    end
  endtask

  task automatic do_reset();
    ref_on = 1'b0;
    rst_n  = 1'b0;
    trim   = '0;
    wait_cycles(4);
    @(posedge clk);
    rst_n <= 1'b1;
    ref0.clear();
    ref1.clear();
    @(negedge clk);
    ref_on = 1'b1;
  endtask

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------
  task automatic t_reset_access();
    int e;
    logic [31:0] data;
    logic hit;
    begin_test("reset_access", e);
    rst_n = 1'b0;
    wait_cycles(3);
    check(!sync0 && !sync1 && sync0_fine == 0 && sync1_fine == 0, "outputs low in reset");
    // Write in the first clock after reset
    @(posedge clk);
    rst_n         <= 1'b1;
    reg_req       <= '0;
    reg_req.wr    <= 1'b1;
    reg_req.addr  <= REG_SYNC0_CYCLE[11:2];
    reg_req.wdata <= 64'h0000_1234;
    reg_req.wstrb <= 8'h0F;
    @(posedge clk);
    reg_req <= '0;
    ref_on = 1'b1;
    reg_read(REG_SYNC0_CYCLE, data, hit);
    check(hit && data == 32'h1234, $sformatf("write in first clock after reset, read %h", data));
    reg_read(REG_SYNC1_DIV, data, hit);
    check(hit && data == (SYNC1_EN ? 1 : 0), $sformatf("divider reset value %0d", data));
    reg_read(12'h20C, data, hit);
    check(!hit, "0x20C is not mapped");
    reg_read(REG_SYNC1_NEXT_HI, data, hit);
    check(hit, "SYNC1_NEXT_HI is mapped");
    end_test("reset_access", e);
  endtask

  task automatic t_cyclic(string name, int pulses, bit random_trim);
    int e;
    longint start;
    longint cyc;
    logic [31:0] data;
    logic hit;
    int irq_start;
    begin_test(name, e);
    irq_start = irq_sync0_count;
    cyc = 3000 + $urandom_range(0, 997);
    start = now_ns() + 4000 + $urandom_range(0, 999);
    configure(start, cyc, 700, 0, 1);
    activate(MODE_CYCLIC, 0, start, cyc, 700, 0, 1);
    reg_read(REG_SYNC_CTRL, data, hit);
    check(data[0] == 1, "SYNC0 runs after activation");
    for (int n = 0; n < pulses; n++) begin
      if (random_trim) trim = $signed(32'($urandom_range(0, 8_000_000))) - 32'sd4_000_000;
      wait_ns(cyc);
    end
    check(irq_sync0_count - irq_start == ref0.rises, $sformatf(
          "%0d interrupts for %0d rising edges", irq_sync0_count - irq_start, ref0.rises));
    check(ref0.rises >= pulses - 1, $sformatf("%s: %0d rising edges", name, ref0.rises));
    reg_read(REG_SYNC0_NEXT_LO, data, hit);
    check(hit && longint'(data) == (ref0.rise_q[0] & 64'hFFFF_FFFF), $sformatf(
          "SYNC0_NEXT %0d against %0d", data, ref0.rise_q[0]));
    deactivate();
    check(!sync0, "output low after deactivation");
    trim = '0;
    end_test(name, e);
  endtask

  // Jitter with the trim walking by at most the slew limit per period
  task automatic t_jitter();
    int e;
    longint start;
    longint cyc;
    longint slew;
    real sigma;
    int bound;
    int worst;
    longint p_prev;
    begin_test("jitter", e);
    cyc   = 10_000;
    slew  = 25_000;
    sigma = real'(slew) * (2.0 ** -32) * (real'(cyc) / 1.875) * 256.0;
    bound = int'($floor(sigma / 30.0));
    bound = bound + ((sigma - 30.0 * real'(bound) <= 13.0) ? 1 : 2);
    trim  = 32'sd1_000_000;
    start = now_ns() + 5000;
    configure(start, cyc, 2000, 0, 1);
    activate(MODE_CYCLIC, 0, start, cyc, 2000, 0, 1);
    for (int n = 0; n < 120; n++) begin
      wait_ns(cyc);
      trim = trim + $signed(32'($urandom_range(0, 2 * slew))) - 32'(slew);
    end
    worst  = 0;
    p_prev = -1;
    for (int i = 1; i < ref0.rise_real.size(); i++) begin
      longint p;
      p = ref0.rise_real[i] - ref0.rise_real[i-1];
      if (p_prev >= 0) worst = (p - p_prev > worst) ? int'(p - p_prev) : worst;
      if (p_prev >= 0) worst = (p_prev - p > worst) ? int'(p_prev - p) : worst;
      p_prev = p;
    end
    $display(
        "[%0d] jitter: slew term %.2f units, %0d periods, worst difference %0d units, bound %0d",
        cycle, sigma, ref0.rise_real.size() - 1, worst, bound * STEP);
    if (FINE_EN) begin
      check(worst <= bound * STEP, "consecutive periods within the placement bound");
    end else begin
      check(real'(worst) < sigma + 960.0, "consecutive periods below the slew term plus two ticks without fine codes");
    end
    deactivate();
    trim = '0;
    end_test("jitter", e);
  endtask

  task automatic t_single();
    int e;
    longint start;
    logic [31:0] data;
    logic hit;
    begin_test("single_shot", e);
    start = now_ns() + 3000;
    configure(start, 0, 900, 0, 1);
    activate(MODE_SINGLE, 0, start, 0, 900, 0, 1);
    wait_ns(6000);
    check(ref0.rises == 1 && ref0.falls == 1, "one pulse in single-shot mode");
    reg_read(REG_SYNC_CTRL, data, hit);
    check(data[0] == 0, "SYNC0 stopped after the single shot");
    end_test("single_shot", e);
  endtask

  task automatic t_ack();
    int e;
    longint start;
    longint cyc;
    int ovr_irq;
    begin_test("acknowledged", e);
    clear_status();
    ovr_irq = irq_overrun_count;
    cyc = 2000;
    start = now_ns() + 3000;
    configure(start, cyc, 0, 0, 1);
    activate(MODE_ACK, 0, start, cyc, 0, 0, 1);
    wait_ns(start - now_ns() + 500);
    check(sync0 == 1, "pulse high end_ns acknowledged");
    reg_write(REG_SYNC_CMD, 32'h2);
    wait_cycles(2);
    check(sync0 == 0, "acknowledge drops the output");
    // Skip the next acknowledge, so the one after is an overrun
    wait_ns(cyc + 500);
    check(sync0 == 1, "second pulse high");
    wait_ns(cyc);
    check(ref0.overruns == 1, $sformatf("reference saw %0d overruns", ref0.overruns));
    check(status_now() [12] == 1, "OVERRUN0 set");
    check(irq_overrun_count == ovr_irq + 1, "overrun interrupt");
    reg_write(REG_SYNC_CMD, 32'h2);
    wait_ns(cyc);
    ref0.next_cycle_ns = cyc;
    reg_write(REG_SYNC_CMD, 32'h3);  // update and acknowledge in one write
    wait_ns(cyc / 2);
    deactivate();
    clear_status();
    check(status_now() [13:8] == 0, $sformatf("status cleared by writing ones (%h)", status_now()));
    end_test("acknowledged", e);
  endtask

  task automatic t_refusals();
    int e;
    int err_irq;
    longint start;
    logic [31:0] data;
    logic hit;
    begin_test("late_and_refused", e);
    clear_status();
    err_irq = irq_err_count;
    // Late start
    start   = now_ns() + 120;
    configure(start, 3000, 500, 0, 1);
    ref0.clear();
    reg_write(REG_SYNC_CTRL, 32'h1);
    wait_cycles(80);
    check(status_now() [8] == 1, "START_LATE for a start inside the guard");
    check(status_now() [0] == 0, "late start refused");
    check(irq_err_count == err_irq + 1, "error interrupt for the late start");
    // Cycle shorter than width plus guard
    clear_status();
    start = now_ns() + 5000;
    configure(start, 700, 500, 0, 1);
    reg_write(REG_SYNC_CTRL, 32'h1);
    wait_cycles(4);
    check(status_now() [9] == 1 && status_now() [0] == 0, "short cycle refused");
    // Width below the minimum
    clear_status();
    configure(start, 3000, 4, 0, 1);
    reg_write(REG_SYNC_CTRL, 32'h1);
    wait_cycles(4);
    check(status_now() [9] == 1 && status_now() [0] == 0, "narrow pulse refused");
    // Reserved mode
    clear_status();
    configure(start, 3000, 500, 0, 1);
    reg_write(REG_SYNC_CTRL, 32'hD);
    wait_cycles(4);
    check(status_now() [9] == 1 && status_now() [0] == 0, "reserved mode refused");
    if (SYNC1_EN) begin
      // Shift that does not fit its period, and a zero divider
      clear_status();
      configure(start, 3000, 500, 2300, 1);
      reg_write(REG_SYNC_CTRL, 32'h3);
      wait_cycles(4);
      check(status_now() [9] == 1 && status_now() [0] == 0,
            "SYNC1 shift that does not fit refused");
      clear_status();
      configure(start, 3000, 500, 100, 0);
      reg_write(REG_SYNC_CTRL, 32'h3);
      wait_cycles(4);
      check(status_now() [9] == 1 && status_now() [0] == 0, "SYNC1 divider of zero refused");
    end
    reg_read(REG_SYNC_CTRL, data, hit);
    check(data[1:0] == 0, "nothing runs after refusals");
    clear_status();
    end_test("late_and_refused", e);
  endtask

  task automatic t_start_rewrite();
    int e;
    longint start;
    logic [31:0] data;
    logic hit;
    begin_test("start_rewritten", e);
    start = now_ns() + 3000;
    configure(start, 2500, 600, 0, 1);
    activate(MODE_CYCLIC, 0, start, 2500, 600, 0, 1);
    reg_write64(REG_SYNC0_START_LO, 64'(start + 777));
    wait_ns(8000);
    reg_read(REG_SYNC0_START_LO, data, hit);
    check(data == 32'(start + 777), "shadow start holds the new value");
    check(ref0.rises >= 3, "pulses at the start copied at activation");
    deactivate();
    end_test("start_rewritten", e);
  endtask

  task automatic t_update();
    int e;
    longint start;
    begin_test("update_at_boundary", e);
    start = now_ns() + 3000;
    configure(start, 2500, 600, 0, 1);
    activate(MODE_CYCLIC, 0, start, 2500, 600, 0, 1);
    wait_ns(4000);
    reg_write(REG_SYNC0_CYCLE, 3300);
    check(status_now() [2] == 0, "no update pending before the command");
    ref0.next_cycle_ns = 3300;
    reg_write(REG_SYNC_CMD, 32'h1);
    check(status_now() [2] == 1, "update pending");
    wait_ns(12000);
    check(status_now() [2] == 0, "update applied");
    check(ref0.cycle_ns == 3300, "reference switched at a SYNC0 target");
    deactivate();
    end_test("update_at_boundary", e);
  endtask

  // Steps inside the window: backward, forward mid-pulse, forward past the target
  task automatic t_steps_inside();
    int e;
    longint start;
    begin_test("steps_inside_window", e);
    clear_status();
    start = now_ns() + 3000;
    configure(start, 20_000, 3000, 5000, 1);
    activate(MODE_CYCLIC, 1, start, 20_000, 3000, 5000, 1);
    wait_ns(start - now_ns() + 1000);
    check(sync0 == 1, "pulse in progress before the step");
    // Backward step mid-pulse drops the pulse, the next target stays
    step_time(-2000);
    wait_cycles(2);
    @(negedge clk);
    check(sync0 == 0, "step drops the pulse");
    wait_ns(25_000);
    check(ref0.rises == 2, $sformatf("edges continue after a backward step (%0d)", ref0.rises));
    // Forward step past the next target: late, output stops
    wait_ns(ref0.rise_q[0] - now_ns() - 10_000);
    step_time(20_000);
    wait_cycles(100);
    check(status_now() [10] == 1, "LATE0 after a step past the target");
    check(status_now() [0] == 0, "SYNC0 stopped");
    check(ref0.lates == 1, "reference saw the late target");
    clear_status();
    end_test("steps_inside_window", e);
  endtask

  // A step past both pending targets: each check reports its own late target,
  // whichever ends first, so repeat it for both orders of the random results
  task automatic t_step_both_late();
    int e;
    longint start;
    begin_test("step_both_late", e);
    for (int run = 0; run < 8; run++) begin
      clear_status();
      start = now_ns() + 6000;
      configure(start, 15_000, 2000, 4000, 1);
      activate(MODE_CYCLIC, 1, start, 15_000, 2000, 4000, 1);
      wait_ns(start - now_ns() - 5000 + 100 * run);
      step_time(12_000);
      wait_cycles(150);
      check(status_now() [10] == 1, "LATE0 after a step past both targets");
      check(status_now() [11] == 1, "LATE1 after a step past both targets");
      check(status_now() [1:0] == 2'b00, "both outputs stopped");
      check(ref0.lates == 1 && ref1.lates == 1, "reference saw both late targets");
      deactivate();
    end
    clear_status();
    end_test("step_both_late", e);
  endtask

  // Steps that move the target beyond the window and back
  task automatic t_steps_beyond();
    int e;
    longint start;
    begin_test("steps_beyond_window", e);
    clear_status();
    start = now_ns() + 3000;
    configure(start, 200_000, 1000, 0, 1);
    activate(MODE_CYCLIC, 0, start, 200_000, 1000, 0, 1);
    wait_ns(5000);
    check(ref0.rises == 1, "first pulse");
    // Backward by 600 us: the next target is now beyond the window
    step_time(-600_000);
    wait_cycles(2);
    wait_ns(850_000);
    check(ref0.rises == 2, $sformatf(
          "target re-armed after a backward step of 600 us (%0d)", ref0.rises));
    // Forward by 600 us past the next target
    step_time(600_000);
    wait_cycles(100);
    check(status_now() [10] == 1 && status_now() [0] == 0,
          "forward step beyond the window is late");
    clear_status();
    end_test("steps_beyond_window", e);
  endtask

  // Start far beyond the window: armed by a re-check
  task automatic t_far_start();
    int e;
    longint start;
    begin_test("far_start", e);
    start = now_ns() + 900_000;
    configure(start, 5000, 1000, 0, 1);
    activate(MODE_CYCLIC, 0, start, 5000, 1000, 0, 1);
    wait_ns(912_000);
    check(ref0.rises >= 2, $sformatf("far start fired (%0d)", ref0.rises));
    deactivate();
    end_test("far_start", e);
  endtask

  task automatic t_sync1(string name, longint shift, int div);
    int e;
    longint start;
    logic [31:0] data;
    logic hit;
    begin_test(name, e);
    start = now_ns() + 3000;
    configure(start, 4000, 800, shift, div);
    activate(MODE_CYCLIC, 1, start, 4000, 800, shift, div);
    wait_ns(4000 * 9 + 3000);
    check(ref1.rises >= 8 / div, $sformatf("%s: %0d SYNC1 pulses", name, ref1.rises));
    reg_read(REG_SYNC_CTRL, data, hit);
    check(data[1:0] == 2'b11, "both outputs run");
    // Switch SYNC1 off alone
    reg_write(REG_SYNC_CTRL, 32'h1);
    wait_ns(5000);
    check(!sync1, "SYNC1 off");
    deactivate();
    end_test(name, e);
  endtask

  task automatic t_reset_mid_pulse();
    int e;
    longint start;
    begin_test("reset_mid_pulse", e);
    start = now_ns() + 3000;
    configure(start, 5000, 2000, 1000, 1);
    activate(MODE_CYCLIC, 1, start, 5000, 2000, 1000, 1);
    wait_ns(start - now_ns() + 1500);
    check(sync0 == 1, "pulse in progress");
    ref_on = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(sync0 == 0 && sync1 == 0 && sync0_fine == 0, "reset drops the outputs");
    check(u_dut.o_seq_req == 0, "no request in reset");
    wait_cycles(3);
    @(posedge clk);
    rst_n <= 1'b1;
    ref0.clear();
    ref1.clear();
    @(negedge clk);
    ref_on = 1'b1;
    wait_cycles(50);
    check(status_now() == 0, "status clear after reset");
    // The generator works again after reset
    start = now_ns() + 3000;
    configure(start, 5000, 2000, 1000, 1);
    activate(MODE_CYCLIC, 1, start, 5000, 2000, 1000, 1);
    wait_ns(12_000);
    check(ref0.rises >= 2, "pulses after reset");
    deactivate();
    end_test("reset_mid_pulse", e);
  endtask

  // Deactivate while the first check is in flight and activate again at once
  task automatic t_reactivate();
    int e;
    longint start;
    begin_test("reactivate_in_flight", e);
    clear_status();
    start = now_ns() + 3000;
    configure(start, 2500, 600, 0, 1);
    reg_write_pair(REG_SYNC_CTRL, 32'h1, REG_SYNC_CTRL, 32'h0);
    start = now_ns() + 2000;
    configure(start, 2900, 700, 0, 1);
    activate(MODE_CYCLIC, 0, start, 2900, 700, 0, 1);
    wait_ns(12_000);
    check(ref0.rises >= 4, $sformatf("pulses of the second activation (%0d)", ref0.rises));
    check(status_now() [13:8] == 0, $sformatf("no error after reactivation (%h)", status_now()));
    deactivate();
    end_test("reactivate_in_flight", e);
  endtask

  // One write, returning the clock in which it is on the register path and
  // the system time of that clock
  task automatic write_on_path(logic [11:0] addr, logic [31:0] data, output longint on_clock,
                               output t96_t on_time);
    @(posedge clk);
    reg_req       <= '0;
    reg_req.wr    <= 1'b1;
    reg_req.addr  <= addr[11:2];
    reg_req.wdata <= addr[2] ? {data, 32'h0} : {32'h0, data};
    reg_req.wstrb <= addr[2] ? 8'hF0 : 8'h0F;
    @(negedge clk);
    on_clock = cycle;
    on_time  = time_now;
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
  endtask

  // Index of the first last result of source j on the bus at or after clock k
  function automatic int last_after(int j, longint k);
    for (int i = 0; i < last_clock.size(); i++) begin
      if (last_job[i] == j && last_clock[i] >= k) return i;
    end
    return -1;
  endfunction

  // A late first SYNC1 target while an update is pending (specification,
  // SYNC generator: Activation, Update, Targets and the window). The first
  // SYNC1 check of an activation takes a later time d than the SYNC0 check
  // when a SYNC1 job of the previous activation is still in flight. The
  // stand-in holds such a job, so that the start passes the SYNC0 check and
  // the start plus the shift fails the SYNC1 check, and UPDATE is written in
  // between. The specification gives the outcome: the activation is refused
  // with START_LATE, both outputs stop, LATE0 and LATE1 stay clear, SYNC0_NEXT
  // keeps the start and SYNC1_NEXT shows the late target, and the pending
  // update is not applied but stays set until the next write of SYNC_CTRL
  // with ACT0 set, which clears it at the end of its clock.
  task automatic t_late_first_sync1();
    int e;
    longint start1_ns;
    longint start2_ns;
    longint cyc;
    longint width;
    longint shift;
    longint a1;
    longint a2;
    longint c_upd;
    longint c_act;
    longint deadline;
    longint old_req1;
    longint t_on_ns;
    t96_t t_on;
    t96_t t_a2;
    t96_t t_limit;
    ts_t d0;
    ts_t d1;
    ts_t r0;
    ts_t r1;
    int i0;
    int i1;
    int iold;
    int irq_err_at;
    int irq0_at;
    logic [31:0] data;
    logic [31:0] data_hi;
    logic hit;
    bit upd_run0;

    begin_test("late_first_sync1", e);
    clear_status();
    ref0.clear();
    ref1.clear();
    cyc = 3000;
    width = 500;
    shift = 10;

    // Wait until the stand-in is idle, then steer it
    deadline = cycle + 200;
    while ((job_busy[0] || job_busy[1] || seq_req != 0) && cycle < deadline) @(negedge clk);
    check(!job_busy[0] && !job_busy[1], "stand-in idle before the test");
    steer_on     = 1'b1;
    quick_job[0] = 1'b1;
    quick_job[1] = 1'b0;
    hold1_until  = cycle + 1000;

    // First activation, far ahead. Its SYNC0 check ends at once, its SYNC1
    // check is held.
    start1_ns    = now_ns() + 5000;
    configure(start1_ns, cyc, width, shift, 1);
    write_on_path(REG_SYNC_CTRL, {28'h0, 2'(MODE_CYCLIC), 1'b1, 1'b1}, a1, t_on);
    deadline = cycle + 40;
    while (!(gnt_clock[0] >= a1 && gnt_clock[1] >= a1 && !job_busy[0]) && cycle < deadline)
      @(negedge clk);
    check(gnt_clock[0] >= a1 && gnt_clock[1] >= a1 && !job_busy[0] && job_busy[1],
          "first activation: SYNC0 check done, SYNC1 check in flight");
    old_req1 = req_clock[1];

    // Deactivate, write the new start and activate again while the SYNC1 job
    // is held. The start is 21 ns more than the guard ahead of the time of
    // this clock. The SYNC0 check takes its time about four clocks (7.5 ns)
    // later, and the SYNC1 check, after the held job, about 26 clocks (49 ns)
    // later, so the start passes the first and the start plus the shift fails
    // the second. The checks below confirm it from the times taken.
    write_on_path(REG_SYNC_CTRL, 32'h0, c_act, t_on);
    quick_job[1] = 1'b1;
    t_on_ns = now_ns();
    start2_ns = t_on_ns + GUARD_NS + 21;
    reg_write64(REG_SYNC0_START_LO, 64'(start2_ns));
    write_on_path(REG_SYNC_CTRL, {28'h0, 2'(MODE_CYCLIC), 1'b1, 1'b1}, a2, t_a2);
    irq_err_at  = irq_err_count;
    irq0_at     = irq_sync0_count;
    hold1_until = a2 + 20;

    // UPDATE while SYNC0 runs
    @(posedge clk);
    reg_req       <= '0;
    reg_req.wr    <= 1'b1;
    reg_req.addr  <= REG_SYNC_CMD[11:2];
    reg_req.wdata <= {32'h1, 32'h0};
    reg_req.wstrb <= 8'hF0;
    @(negedge clk);
    c_upd    = cycle;
    upd_run0 = status_now() [0];
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);

    // Wait for both first checks of the second activation. The first SYNC1
    // result after the activation ends the held job.
    deadline = a2 + 2 * SEQ_BUDGET + 4;
    iold = -1;
    i1 = -1;
    while (i1 < 0 && cycle < deadline) begin
      @(negedge clk);
      iold = last_after(1, a1 + 1);
      if (iold >= 0) i1 = last_after(1, last_clock[iold] + 1);
    end
    i0 = last_after(0, a2 + 1);
    check(i0 >= 0 && i1 >= 0 && iold >= 0, "both first checks of the second activation ended");
    if (i0 < 0 || i1 < 0 || iold < 0) begin
      end_test("late_first_sync1", e);
      return;
    end

    // The case is reached: the held job of the first activation ended within
    // the sequencer bound, the SYNC1 check took a later time than the SYNC0
    // check, both within SEQ_BUDGET + 2 clocks of the activating write, and
    // by the rule R = T - d < 256 ns the SYNC0 target passed and the SYNC1
    // target was late. UPDATE came after the activation and before the late
    // result, while SYNC0 ran.
    d0 = gnt_opnd[0].d;
    d1 = gnt_opnd[1].d;
    r0 = ts_t'(start2_ns) << 8;
    r0 = r0 - d0;
    r1 = ts_t'(start2_ns + shift) << 8;
    r1 = r1 - d1;
    $display("[%0d] late_first_sync1: a2 %0d, requests %0d and %0d, R0 %0d, R1 %0d (2^-8 ns)", cycle,
             a2, req_clock[0], req_clock[1], $signed(r0), $signed(r1));
    check(last_clock[iold] - old_req1 + 1 <= 40, $sformatf(
          "held SYNC1 job ended %0d clocks after its request", last_clock[iold] - old_req1 + 1));
    check(d1 > d0, "SYNC1 check took a later time than the SYNC0 check");
    t_limit = t_a2 + t96_t'(SEQ_BUDGET + 2) * t96_t'({1'b1, 32'hE000_0000});
    check(d0 >= ts_t'(t_a2 >> 24) && d1 <= ts_t'(t_limit >> 24),
          "both times taken within SEQ_BUDGET + 2 clocks of the activating write");
    check($signed(r0) >= $signed(ts_t'(GUARD_NS) << 8) && last_flag[i0][0] == 1'b0,
          "SYNC0 first target passes its check");
    check($signed(r1) < $signed(ts_t'(GUARD_NS) << 8) && last_flag[i1][0] == 1'b1,
          "SYNC1 first target is late");
    check(c_upd > a2 && c_upd < last_clock[i1] && upd_run0, $sformatf(
          "UPDATE in clock %0d while SYNC0 runs, before the late result in clock %0d",
          c_upd,
          last_clock[i1]
          ));
    check(last_clock[i0] < last_clock[i1], "SYNC0 check ended first");

    // Outcome
    wait_cycles(4);
    @(negedge clk);
    check(status_now() [8] == 1'b1, "START_LATE set by the late first SYNC1 target");
    check(status_now() [11:9] == 3'b000, $sformatf("CFG_ERR, LATE0, LATE1 clear (%h)", status_now()
          ));
    check(status_now() [1:0] == 2'b00, "both outputs stopped");
    check(status_now() [2] == 1'b1, "update still pending after SYNC0 stopped");
    check(irq_err_count == irq_err_at + 1, $sformatf(
          "one error interrupt (%0d)", irq_err_count - irq_err_at));
    reg_read(REG_SYNC_CTRL, data, hit);
    check(data[1:0] == 2'b00, $sformatf("ACT0 and ACT1 read zero (%h)", data));
    reg_read(REG_SYNC0_NEXT_LO, data, hit);
    reg_read(REG_SYNC0_NEXT_HI, data_hi, hit);
    check({data_hi, data} == 64'(start2_ns), $sformatf(
          "SYNC0_NEXT keeps the start (%0d against %0d)", {data_hi, data}, start2_ns));
    reg_read(REG_SYNC1_NEXT_LO, data, hit);
    reg_read(REG_SYNC1_NEXT_HI, data_hi, hit);
    check({data_hi, data} == 64'(start2_ns + shift), $sformatf(
          "SYNC1_NEXT shows the late target (%0d against %0d)", {data_hi, data}, start2_ns + shift
          ));

    // No pulse at the start, and the update stays pending past it
    wait_ns(start2_ns + width + 1000 - now_ns());
    check(irq_sync0_count == irq0_at && !sync0 && !sync1, "no pulse after the refusal");
    check(status_now() [2] == 1'b1, "update still pending after the start has passed");

    // The next write of SYNC_CTRL with ACT0 set clears it at the end of its clock
    configure(now_ns() + 20_000, cyc, width, shift, 1);
    @(posedge clk);
    reg_req       <= '0;
    reg_req.wr    <= 1'b1;
    reg_req.addr  <= REG_SYNC_CTRL[11:2];
    reg_req.wdata <= 64'(4'b0001);
    reg_req.wstrb <= 8'h0F;
    @(negedge clk);
    check(status_now() [2] == 1'b1, "update pending in the clock of the activating write");
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
    check(status_now() [2] == 1'b0, "update pending clear after the activating write");
    check(status_now() [0] == 1'b1, "SYNC0 runs again");

    reg_write(REG_SYNC_CTRL, 32'h0);
    wait_cycles(60);
    steer_on     = 1'b0;
    quick_job[0] = 1'b0;
    quick_job[1] = 1'b0;
    clear_status();
    end_test("late_first_sync1", e);
  endtask

  // An edge on the last grid point with the step up low. With P from 480 to
  // 495 and e = 0, g = 16 and q is at most 15, so up is low, i = 15, and the
  // output changes at E(k+1) with code 15. The time model moves by whole
  // ticks of 480 units, which keep its phase against the nanosecond grid in
  // steps of 32 units, and from reset that phase never gives g = 16. A short
  // trim first moves the phase by 24 units. The start is then picked so that
  // its first rise hit sees P in that range. Cycle and width are multiples of
  // 15 ns (eight ticks), so every later rise and fall sees the same P, and
  // with e = -q their step up stays low too.
  task automatic t_last_grid_point();
    int e;
    longint c;
    longint start;
    longint hit_k;
    longint pos;
    longint cyc;
    longint width;
    bit found;
    t96_t t_c;
    t96_t tick;
    begin_test("last_grid_point", e);
    cyc   = 3000;
    width = 600;
    tick  = t96_t'({1'b1, 32'hE000_0000});

    // Move the phase of the time by 24 units
    trim  = 32'sd3_145_728;
    wait_cycles(128);
    trim = '0;
    wait_cycles(2);
    @(negedge clk);
    c     = cycle;
    t_c   = time_now;

    // Pick a start whose first rise hit sees P from 480 to 495
    found = 1'b0;
    for (longint x = now_ns() + 4000; x < now_ns() + 4015 && !found; x++) begin
      t96_t   target;
      t96_t   t_k;
      longint k;
      target = t96_t'(x) << 32;
      t_k = t_c;
      k = c;
      while (t_k <= target - t96_t'(960) * UNIT) begin
        t_k += tick;
        k++;
      end
      pos = longint'((target - t_k) >> 24) - 450;
      if (pos >= 480 && pos <= 495) begin
        found = 1'b1;
        start = x;
        hit_k = k;
      end
    end
    check(found, "a start whose first hit lies on the last grid point");
    if (!found) begin
      end_test("last_grid_point", e);
      return;
    end
    $display("[%0d] last_grid_point: start %0d, first hit in clock %0d", cycle, start, hit_k);

    configure(start, cyc, width, 0, 1);
    activate(MODE_CYCLIC, 0, start, cyc, width, 0, 1);

    // The first rise changes the output at E(k+1), not at E(k+2)
    while (cycle < hit_k + 1) @(negedge clk);
    check(cycle == hit_k + 1 && sync0 == 1'b0, "output still low in the clock after the hit");
    @(negedge clk);
    check(sync0 == 1'b1 && sync0_fine == 4'd15, $sformatf(
          "rise at E(k+1) with code 15, got level %0d code %0d", sync0, sync0_fine));

    wait_ns(5 * cyc);
    check(ref0.rises >= 5 && ref0.falls >= 5, $sformatf(
          "%0d rises and %0d falls", ref0.rises, ref0.falls));
    check(ref0.last_floor >= ref0.rises + ref0.falls, $sformatf(
          "every edge on the last grid point with the step up low (%0d of %0d)",
          ref0.last_floor,
          ref0.rises + ref0.falls
          ));
    deactivate();
    end_test("last_grid_point", e);
  endtask

  // A load while a reported check is pending. A step past both pending targets
  // requests a check of each. The SYNC0 check ends first, finds its target
  // late, sets LATE0 and stops both outputs, while the SYNC1 check that the
  // step requested goes on to report its own target. An activation with ACT1
  // before that check ends is an activation while a job of the previous
  // activation is in flight: the earlier result is ignored, so LATE1 stays
  // clear although the old SYNC1 target is late, and the first SYNC1 check of
  // the new activation is requested after the earlier job has finished,
  // within 42 clocks. SYNC1_NEXT reads the new start until its target shows.
  task automatic t_load_while_reported();
    int e;
    longint start1_ns;
    longint start2_ns;
    longint cyc;
    longint width;
    longint shift;
    longint c_step;
    longint g_step;
    longint a2;
    longint deadline;
    int i_old;
    int i_new;
    int irq_err_at;
    t96_t t_on;
    logic [31:0] data;
    logic [31:0] data_hi;
    logic hit;

    begin_test("load_while_reported", e);
    clear_status();
    cyc = 15_000;
    width = 2000;
    shift = 4000;

    // Wait until the stand-in is idle, then steer it
    deadline = cycle + 200;
    while ((job_busy[0] || job_busy[1] || seq_req != 0) && cycle < deadline) @(negedge clk);
    check(!job_busy[0] && !job_busy[1], "stand-in idle before the test");
    steer_on     = 1'b1;
    quick_job[0] = 1'b1;
    quick_job[1] = 1'b1;
    hold1_until  = 0;

    // Run both outputs, and write the start of the next activation at once
    start1_ns    = now_ns() + 6000;
    start2_ns    = start1_ns + 30_000;
    configure(start1_ns, cyc, width, shift, 1);
    activate(MODE_CYCLIC, 1, start1_ns, cyc, width, shift, 1);
    reg_write64(REG_SYNC0_START_LO, 64'(start2_ns));
    wait_ns(start1_ns - now_ns() - 5000);
    check(status_now() [1:0] == 2'b11 && !job_busy[0] && !job_busy[1],
          "both outputs run with their first checks done");

    // Hold the SYNC1 results, then step past both pending targets
    hold1_until = cycle + 1000;
    c_step = cycle;
    step_time(12_000);
    irq_err_at = irq_err_count;
    deadline   = cycle + 30;
    while ((status_now() [0] || gnt_clock[1] <= c_step) && cycle < deadline) @(negedge clk);
    g_step = gnt_clock[1];
    check(status_now() [10] == 1'b1 && status_now() [0] == 1'b0, $sformatf(
          "SYNC0 late after the step (%h)", status_now()));
    check(g_step > c_step && last_after(1, g_step) < 0,
          "SYNC1 check of the step granted and not ended");

    // Activate again while that check is held
    ref0.clear();
    ref1.clear();
    ref0.follower = ref1;
    ref0.shift_ns = shift;
    ref0.div      = 1;
    ref1.mode     = MODE_CYCLIC;
    ref1.width_ns = width;
    ref1.active   = 1'b1;
    write_on_path(REG_SYNC_CTRL, {28'h0, 2'(MODE_CYCLIC), 1'b1, 1'b1}, a2, t_on);
    ref0.start(start2_ns, MODE_CYCLIC, cyc, width);
    check(last_after(1, g_step) < 0, "activation before the held check ended");
    hold1_until = a2 + 6;

    // The held check ends late, and the new SYNC1 check is requested after it
    deadline = a2 + 60;
    i_old = -1;
    while (i_old < 0 && cycle < deadline) begin
      @(negedge clk);
      i_old = last_after(1, g_step);
    end
    check(i_old >= 0, "held SYNC1 check ended");
    if (i_old < 0) begin
      steer_on = 1'b0;
      end_test("load_while_reported", e);
      return;
    end
    check(last_flag[i_old][0] == 1'b1, "the held check found the old SYNC1 target late");
    reg_read(REG_SYNC1_NEXT_LO, data, hit);
    check(data == 32'(start2_ns), $sformatf(
          "SYNC1_NEXT shows the new start after the ignored result (%0d against %0d)",
          data,
          32'(start2_ns)
          ));
    deadline = a2 + 60;
    while (req_clock[1] <= last_clock[i_old] && cycle < deadline) @(negedge clk);
    check(req_clock[1] > last_clock[i_old] && req_clock[1] <= a2 + 42, $sformatf(
          "new SYNC1 check requested in clock %0d, after the earlier job ended in clock %0d",
          req_clock[1],
          last_clock[i_old]
          ));
    i_new = -1;
    while (i_new < 0 && cycle < deadline) begin
      @(negedge clk);
      i_new = last_after(1, last_clock[i_old] + 1);
    end
    check(i_new >= 0 && last_flag[i_new][0] == 1'b0, "new SYNC1 check passes");

    // Outcome
    wait_cycles(4);
    @(negedge clk);
    check(status_now() [10] == 1'b1, "LATE0 set by the step");
    check(status_now() [11] == 1'b0 && status_now() [9:8] == 2'b00, $sformatf(
          "LATE1, CFG_ERR and START_LATE clear (%h)", status_now()));
    check(status_now() [1:0] == 2'b11, "both outputs run after the activation");
    check(irq_err_count == irq_err_at + 1, $sformatf(
          "one error interrupt (%0d)", irq_err_count - irq_err_at));
    reg_read(REG_SYNC0_NEXT_LO, data, hit);
    reg_read(REG_SYNC0_NEXT_HI, data_hi, hit);
    check({data_hi, data} == 64'(start2_ns), $sformatf(
          "SYNC0_NEXT shows the new start (%0d against %0d)", {data_hi, data}, start2_ns));
    reg_read(REG_SYNC1_NEXT_LO, data, hit);
    reg_read(REG_SYNC1_NEXT_HI, data_hi, hit);
    check({data_hi, data} == 64'(start2_ns + shift), $sformatf(
          "SYNC1_NEXT shows the new SYNC1 target (%0d against %0d)",
          {
            data_hi, data
          },
          start2_ns + shift
          ));

    // Pulses of the new activation, checked edge by edge against the reference
    wait_ns(start2_ns + cyc + shift + width + 1000 - now_ns());
    check(ref0.rises >= 2 && ref1.rises >= 2, $sformatf(
          "pulses of the new activation (%0d SYNC0, %0d SYNC1)", ref0.rises, ref1.rises));
    reg_write(REG_SYNC_CTRL, 32'h0);
    wait_cycles(60);
    steer_on     = 1'b0;
    quick_job[0] = 1'b0;
    quick_job[1] = 1'b0;
    clear_status();
    end_test("load_while_reported", e);
  endtask

  // An activation in the clock of the last result of an earlier SYNC1 check
  // (specification, SYNC generator, subsection Activation). A result of a job
  // issued before an activation never acts in or after its clock, so the late
  // old target sets neither LATE1 nor START_LATE, and the new activation runs
  // as without that job. The old job is the check that a step past both
  // targets requested and that goes on after LATE0 stops the outputs, or the
  // check that a step requested for a single-shot SYNC1 still running after
  // SYNC0 stopped. The last case lands the activation before the three
  // results of that check, and one more clears ACT1, which stops SYNC1.
  typedef enum int {
    OLD_REPORTED,
    OLD_LEFTOVER,
    OLD_LEFTOVER_EARLY,
    OLD_LEFTOVER_NO_ACT1
  } old_job_e;

  // Set up the old SYNC1 check and return the clock of its grant. Its
  // results are held by the stand-in.
  task automatic hold_old_sync1_check(old_job_e kind, output longint g_step);
    longint start1_ns;
    longint c_step;
    longint deadline;

    if (kind == OLD_REPORTED) begin
      // Both outputs run, then a step past both pending targets
      start1_ns = now_ns() + 6000;
      configure(start1_ns, 15_000, 2000, 4000, 1);
      activate(MODE_CYCLIC, 1, start1_ns, 15_000, 2000, 4000, 1);
      wait_ns(start1_ns - now_ns() - 5000);
      check(status_now() [1:0] == 2'b11 && !job_busy[0] && !job_busy[1],
            "both outputs run with their first checks done");
    end else begin
      // A single shot whose SYNC1 target lies well after the SYNC0 pulse
      start1_ns = now_ns() + 6000;
      configure(start1_ns, 0, 1000, 20_000, 1);
      activate(MODE_SINGLE, 1, start1_ns, 0, 1000, 20_000, 1);
      wait_ns(start1_ns + 2000 - now_ns());
      check(status_now() [1:0] == 2'b10 && ref0.rises == 1 && ref0.falls == 1 && !job_busy[1],
            $sformatf("SYNC0 stopped after its pulse, SYNC1 waits (%h)", status_now()));
    end

    // Hold the SYNC1 results and step past the pending targets
    hold1_until = cycle + 1000;
    c_step = cycle;
    step_time((kind == OLD_REPORTED) ? 12_000 : 30_000);
    deadline = cycle + 30;
    while ((((kind == OLD_REPORTED) && status_now() [0]) || (gnt_clock[1] <= c_step)) &&
           cycle < deadline)
      @(negedge clk);
    wait_cycles(4);
    @(negedge clk);
    g_step = gnt_clock[1];
    check(g_step > c_step && last_after(1, g_step) < 0,
          "SYNC1 check of the step granted and not ended");
    if (kind == OLD_REPORTED) begin
      check(status_now() [10] == 1'b1 && status_now() [1:0] == 2'b00, $sformatf(
            "LATE0 after the step stopped both outputs (%h)", status_now()));
    end else begin
      check(status_now() [1:0] == 2'b10 && status_now() [13:8] == 0, $sformatf(
            "SYNC1 still runs with no error while its check is held (%h)", status_now()));
    end
  endtask

  task automatic t_activate_at_old_result();
    int e;
    longint start2_ns;
    longint cyc;
    longint width;
    longint shift;
    longint g_step;
    longint a2;
    longint release_at;
    longint deadline;
    longint old_last;
    int before_last;
    int i_old;
    int i_new;
    int irq_err_at;
    bit with1;
    t96_t t_on;
    logic [31:0] data;
    logic [31:0] data_hi;
    logic hit;

    begin_test("activate_at_old_result", e);
    for (int k = 0; k < 4; k++) begin
      old_job_e kind;
      string label;
      kind  = old_job_e'(k);
      label = kind.name();
      $display("[%0d] %s", cycle, label);
      clear_status();

      // Wait until the stand-in is idle, then steer it
      deadline = cycle + 200;
      while ((job_busy[0] || job_busy[1] || seq_req != 0) && cycle < deadline) @(negedge clk);
      check(!job_busy[0] && !job_busy[1], "stand-in idle before the test");
      steer_on     = 1'b1;
      quick_job[0] = 1'b1;
      quick_job[1] = 1'b1;
      hold1_until  = 0;

      hold_old_sync1_check(kind, g_step);
      irq_err_at  = irq_err_count;

      // Configuration of the new activation
      cyc         = 15_000;
      width       = 2000;
      shift       = 4000;
      with1       = (kind != OLD_LEFTOVER_NO_ACT1);
      before_last = (kind == OLD_LEFTOVER_EARLY) ? 3 : 0;
      start2_ns   = now_ns() + 6000;
      configure(start2_ns, cyc, width, shift, 1);

      // Release the held results, which then come one a clock, and land the
      // activating write on the register path in the clock of the last one,
      // or before the first
      release_at  = cycle + 10;
      hold1_until = release_at;
      while (cycle < release_at + 2 - before_last) @(negedge clk);
      ref0.clear();
      ref1.clear();
      ref0.follower = ref1;
      ref0.shift_ns = shift;
      ref0.div      = 1;
      ref1.mode     = MODE_CYCLIC;
      ref1.width_ns = width;
      ref1.active   = with1;
      write_on_path(REG_SYNC_CTRL, {28'h0, 2'(MODE_CYCLIC), with1, 1'b1}, a2, t_on);
      ref0.start(start2_ns, MODE_CYCLIC, cyc, width);
      if (with1) begin
        reg_read(REG_SYNC1_NEXT_LO, data, hit);
        check(data == 32'(start2_ns), $sformatf(
              "%s: SYNC1_NEXT reads the new start after the activation (%0d against %0d)",
              label,
              data,
              32'(start2_ns)
              ));
      end

      // The old check ended, late, in the planned clock
      deadline = a2 + 60;
      i_old = -1;
      while (i_old < 0 && cycle < deadline) begin
        @(negedge clk);
        i_old = last_after(1, g_step);
      end
      check(i_old >= 0, $sformatf("%s: held SYNC1 check ended", label));
      if (i_old < 0) break;
      old_last = last_clock[i_old];
      check(old_last == a2 + before_last && last_flag[i_old][0] == 1'b1, $sformatf(
            "%s: old check ended late in clock %0d, activation in clock %0d", label, old_last, a2));

      // The first checks of the new activation. Without a job in flight after
      // the activating clock both request in clock a + 2, otherwise SYNC1
      // requests after the old job has ended, within 42 clocks.
      deadline = a2 + 60;
      while ((req_clock[0] < a2 || (with1 && req_clock[1] <= old_last)) && cycle < deadline)
      @(negedge clk);
      check(req_clock[0] == a2 + 2, $sformatf(
            "%s: SYNC0 check requested in clock %0d", label, req_clock[0]));
      if (with1 && before_last == 0) begin
        check(req_clock[1] == a2 + 2, $sformatf(
              "%s: SYNC1 check requested with SYNC0, in clock %0d", label, req_clock[1]));
      end else if (with1) begin
        check(req_clock[1] > old_last && req_clock[1] <= a2 + 42, $sformatf(
              "%s: SYNC1 check requested in clock %0d, after the old job ended in clock %0d",
              label,
              req_clock[1],
              old_last
              ));
      end
      if (with1) begin
        i_new = -1;
        while (i_new < 0 && cycle < deadline) begin
          @(negedge clk);
          i_new = last_after(1, old_last + 1);
        end
        check(i_new >= 0 && last_flag[i_new][0] == 1'b0, $sformatf(
              "%s: new SYNC1 check passes", label));
      end

      // Outcome: no status or interrupt from the old result
      wait_cycles(4);
      @(negedge clk);
      check(status_now() [11] == 1'b0 && status_now() [9:8] == 2'b00, $sformatf(
            "%s: LATE1, CFG_ERR and START_LATE clear (%h)", label, status_now()));
      check(status_now() [10] == (kind == OLD_REPORTED), $sformatf(
            "%s: LATE0 only from the step past both targets (%h)", label, status_now()));
      check(status_now() [1:0] == {with1, 1'b1}, $sformatf(
            "%s: outputs of the new activation run (%h)", label, status_now()));
      check(irq_err_count == irq_err_at, $sformatf(
            "%s: no error interrupt after the step (%0d)", label, irq_err_count - irq_err_at));
      reg_read(REG_SYNC0_NEXT_LO, data, hit);
      reg_read(REG_SYNC0_NEXT_HI, data_hi, hit);
      check(
          {data_hi, data} == 64'(start2_ns), $sformatf(
          "%s: SYNC0_NEXT shows the new start (%0d against %0d)", label, {data_hi, data}, start2_ns
          ));
      if (with1) begin
        reg_read(REG_SYNC1_NEXT_LO, data, hit);
        reg_read(REG_SYNC1_NEXT_HI, data_hi, hit);
        check({data_hi, data} == 64'(start2_ns + shift), $sformatf(
              "%s: SYNC1_NEXT shows the new SYNC1 target (%0d against %0d)",
              label,
              {
                data_hi, data
              },
              start2_ns + shift
              ));
      end

      // Pulses of the new activation, checked edge by edge against the reference
      wait_ns(start2_ns + cyc + shift + width + 1000 - now_ns());
      check(ref0.rises >= 2 && ref1.rises == (with1 ? ref0.rises : 0), $sformatf(
            "%s: pulses of the new activation (%0d SYNC0, %0d SYNC1)", label, ref0.rises, ref1.rises
            ));
      reg_write(REG_SYNC_CTRL, 32'h0);
      wait_cycles(60);
      steer_on     = 1'b0;
      quick_job[0] = 1'b0;
      quick_job[1] = 1'b0;
    end
    steer_on = 1'b0;
    clear_status();
    end_test("activate_at_old_result", e);
  endtask

  // Signed distance of a time from a whole-ns target, in 2^-8 ns
  function automatic longint units_from(t96_t at, longint target_ns);
    t96_t target;
    target = t96_t'(target_ns) << 32;
    if (at >= target) return longint'((at - target) >> 24);
    return -longint'((target - at) >> 24);
  endfunction

  // Check one SYNC1 pulse against its target and the width of its base
  function automatic void check_sync1_pulse(string label, longint rise_ns, longint fall_ns);
    longint rise_err;
    longint fall_err;
    real    pulse;
    rise_err = units_from(sync1_rise_time, rise_ns);
    fall_err = units_from(sync1_fall_time, fall_ns);
    pulse = real'(units_from(sync1_fall_time, 0) - units_from(sync1_rise_time, 0)) / 256.0;
    $display("[%0d] %s: SYNC1 rise %0d and fall %0d units off, pulse %0.3f ns (%0d expected)",
             cycle, label, rise_err, fall_err, pulse, fall_ns - rise_ns);
    if (FINE_EN) begin
      check(rise_err >= -STEP && rise_err <= STEP, $sformatf(
            "%s: SYNC1 rise within one fine step of %0d ns (%0d units)", label, rise_ns, rise_err));
      check(fall_err >= -STEP && fall_err <= STEP, $sformatf(
            "%s: SYNC1 fall within one fine step of %0d ns (%0d units)", label, fall_ns, fall_err));
    end else begin
      check(rise_err >= 0 && rise_err < 480, $sformatf(
            "%s: SYNC1 rise within one clock after %0d ns (%0d units)", label, rise_ns, rise_err));
      check(fall_err >= 0 && fall_err < 480, $sformatf(
            "%s: SYNC1 fall within one clock after %0d ns (%0d units)", label, fall_ns, fall_err));
    end
  endfunction

  // A SYNC1 pulse keeps the width that is active when SYNC1 takes its base
  // (specification, SYNC generator, subsections SYNC1 and Update). The width
  // is updated at target X, whose SYNC1 base was taken before, and the SYNC1
  // target X + shift is then checked again: after a small backward step in
  // the first case, and in the second because it waits beyond the window.
  // Either way its fall is expected at X + shift + the old width.
  task automatic t_sync1_width_at_base();
    int e;
    longint start;
    longint base;
    longint cyc;
    longint width;
    longint shift;
    int falls_at;
    begin_test("sync1_width_at_base", e);

    for (int run = 0; run < 2; run++) begin
      string label;
      label = (run == 0) ? "step" : "beyond window";
      clear_status();
      width = 2000;
      cyc   = (run == 0) ? 15_000 : 1_000_000;
      shift = (run == 0) ? 4000 : 600_000;
      start = now_ns() + 6000;
      base  = start + cyc;
      $display("[%0d] %s: cycle %0d, width %0d, shift %0d, start %0d, update at %0d", cycle, label,
               cyc, width, shift, start, base);
      configure(start, cyc, width, shift, 1);
      activate(MODE_CYCLIC, 1, start, cyc, width, shift, 1);

      // Update the width once the first SYNC1 pulse is over
      wait_ns(start + shift + width + 1000 - now_ns());
      check(ref1.rises == 1 && ref1.falls == 1, $sformatf(
            "%s: first SYNC1 pulse (%0d rises, %0d falls)", label, ref1.rises, ref1.falls));
      check_sync1_pulse({label, ", first pulse"}, start + shift, start + shift + width);
      reg_write(REG_SYNC0_WIDTH, 32'd1000);
      ref0.next_cycle_ns = cyc;
      reg_write(REG_SYNC_CMD, 32'h1);
      check(status_now() [2] == 1'b1, $sformatf("%s: update pending", label));

      // Step back by 100 ns between the update target and its SYNC1 rise
      wait_ns(base + width + 1000 - now_ns());
      check(status_now() [2] == 1'b0 && status_now() [9] == 1'b0, $sformatf(
            "%s: update applied at %0d (%h)", label, base, status_now()));
      if (run == 0) begin
        step_time(-100);
        wait_cycles(2);
      end

      // The SYNC1 pulse of that base, then stop before the next SYNC0 target
      falls_at = sync1_fall_count;
      wait_ns(base + shift + width + 1000 - now_ns());
      check(sync1_fall_count == falls_at + 1, $sformatf(
            "%s: one SYNC1 pulse of base %0d (%0d falls)",
            label,
            base,
            sync1_fall_count - falls_at
            ));
      if (sync1_fall_count == falls_at + 1)
        check_sync1_pulse(label, base + shift, base + shift + width);
      check(status_now() [13:8] == 0 && status_now() [1:0] == 2'b11, $sformatf(
            "%s: both outputs run with no error (%h)", label, status_now()));
      deactivate();
    end
    clear_status();
    end_test("sync1_width_at_base", e);
  endtask

  // An expected output change: at a target time, within one fine step or,
  // without fine codes, up to one clock after it, or else in a given clock
  // with code 0
  typedef struct {
    bit     level;
    bit     in_clock;
    longint value;
  } edge_exp_t;

  function automatic edge_exp_t edge_at(bit level, longint target_ns);
    return '{level, 1'b0, target_ns};
  endfunction

  function automatic edge_exp_t edge_in(bit level, longint k);
    return '{level, 1'b1, k};
  endfunction

  // Compare the logged changes of one output with the expected ones
  function automatic void check_edges(string label, string name, edge_t got[$], edge_exp_t want[$]);
    int n;
    checks++;
    if (got.size() != want.size()) begin
      fail($sformatf("%s: %s made %0d changes, not %0d", label, name, got.size(), want.size()));
      foreach (got[i]) begin
        longint at_units;
        at_units = units_from(got[i].at, 0);
        $display("[%0d] %s: %s change %0d to %0d in clock %0d, code %0d, at %0d units", cycle,
                 label, name, i, got[i].level, got[i].clock, got[i].code, at_units);
      end
    end
    n = (got.size() < want.size()) ? got.size() : want.size();
    for (int i = 0; i < n; i++) begin
      checks++;
      if (want[i].in_clock) begin
        if (got[i].level != want[i].level || got[i].clock != want[i].value || got[i].code != 0)
          fail($sformatf(
               "%s: %s change %0d to %0d in clock %0d with code %0d, expected %0d in clock %0d with code 0",
               label,
               name,
               i,
               got[i].level,
               got[i].clock,
               got[i].code,
               want[i].level,
               want[i].value
               ));
      end else begin
        longint err;
        bit     near;
        err  = units_from(got[i].at, want[i].value);
        near = FINE_EN ? (err >= -STEP && err <= STEP) : (err >= 0 && err < 480);
        if (got[i].level != want[i].level || !near)
          fail($sformatf(
               "%s: %s change %0d to %0d lies %0d units from %0d ns, expected a change to %0d",
               label,
               name,
               i,
               got[i].level,
               err,
               want[i].value,
               want[i].level
               ));
      end
    end
  endfunction

  // Read a register at the port and compare it under a mask
  task automatic check_reg(string label, logic [11:0] addr, logic [31:0] mask, logic [31:0] want);
    logic [31:0] data;
    logic        hit;
    reg_read(addr, data, hit);
    check(
        hit && (data & mask) == want, $sformatf(
        "%s: register 0x%h reads 0x%h under mask 0x%h, expected 0x%h", label, addr, data, mask, want
        ));
  endtask

  // Log the output changes from here on, in place of the reference
  task automatic begin_edge_log();
    ref_on = 1'b0;
    edges0.delete();
    edges1.delete();
    edge_log_on = 1'b1;
  endtask

  task automatic end_edge_log();
    reg_write(REG_SYNC_CTRL, 32'h0);
    wait_cycles(60);
    clear_status();
    edge_log_on = 1'b0;
    ref0.clear();
    ref1.clear();
    ref_on = 1'b1;
  endtask

  // A reactivation with ACT1 while a single-shot SYNC1 of the earlier
  // activation is high (specification, SYNC generator, subsections Activation
  // and SYNC1). The write ends the old pulse in its own clock, so SYNC1 is
  // low with code 0 from the next clock, and SYNC1 starts again with the new
  // first target 2,000 ns after the old falling target. It makes that one
  // pulse and stops, after which ACT1 and SYNC_STATUS bit 1 read zero.
  task automatic t_single_reactivate();
    int e;
    longint start1_ns;
    longint start2_ns;
    longint a1;
    longint a2;
    t96_t t_on;
    edge_exp_t want0[$];
    edge_exp_t want1[$];

    begin_test("single_reactivate", e);
    begin_edge_log();
    clear_status();

    // Single shot, SYNC1 high from start + 2,500 to start + 7,500
    start1_ns = now_ns() + 2000;
    configure(start1_ns, 200_000, 5000, 2500, 1);
    write_on_path(REG_SYNC_CTRL, 32'h7, a1, t_on);
    wait_ns(start1_ns + 5500 - now_ns());
    check(sync1 && !sync0, "SYNC1 high after SYNC0 has stopped");

    // Activate again while that pulse is high
    start2_ns = now_ns() + 1000;
    configure(start2_ns, 4000, 100, 3000, 1);
    write_on_path(REG_SYNC_CTRL, 32'h7, a2, t_on);
    $display("[%0d] single_reactivate: old SYNC1 fall at %0d ns, new SYNC1 target %0d ns", cycle,
             start1_ns + 7500, start2_ns + 3000);
    wait_ns(start2_ns + 3100 + 4000 - now_ns());

    want0.push_back(edge_at(1, start1_ns));
    want0.push_back(edge_at(0, start1_ns + 5000));
    want0.push_back(edge_at(1, start2_ns));
    want0.push_back(edge_at(0, start2_ns + 100));
    want1.push_back(edge_at(1, start1_ns + 2500));
    want1.push_back(edge_in(0, a2 + 1));
    want1.push_back(edge_at(1, start2_ns + 3000));
    want1.push_back(edge_at(0, start2_ns + 3100));
    check_edges("single_reactivate", "SYNC0", edges0, want0);
    check_edges("single_reactivate", "SYNC1", edges1, want1);
    check_reg("single_reactivate", REG_SYNC_STATUS, 32'hFFFF_FFFF, 32'h0);
    check_reg("single_reactivate", REG_SYNC_CTRL, 32'hFFFF_FFFF, 32'h4);
    check_reg("single_reactivate", REG_SYNC1_NEXT_LO, 32'hFFFF_FFFF, 32'(start2_ns + 3000));
    end_edge_log();
    end_test("single_reactivate", e);
  endtask

  // A cyclic reactivation whose first SYNC1 target lies inside the old
  // single-shot SYNC1 pulse (specification, SYNC generator, subsections SYNC1
  // and Requests that meet). The old pulse ends at the write, and every SYNC1
  // rise of the new activation, the first included, lies within one fine
  // step of its target.
  task automatic t_sync1_inside_old_pulse();
    int e;
    longint start1_ns;
    longint start2_ns;
    longint a1;
    longint a2;
    t96_t t_on;
    edge_exp_t want0[$];
    edge_exp_t want1[$];

    begin_test("sync1_inside_old_pulse", e);
    begin_edge_log();
    clear_status();

    // Single shot, SYNC0 high for 100 us, SYNC1 from start + 3,000 to start + 103,000
    start1_ns = now_ns() + 2000;
    configure(start1_ns, 200_000, 100_000, 3000, 1);
    write_on_path(REG_SYNC_CTRL, 32'h7, a1, t_on);
    wait_ns(start1_ns + 100_200 - now_ns());
    check(sync1 && !sync0, "SYNC1 high after SYNC0 has stopped");

    // Cyclic with both outputs, the first SYNC1 target at the start
    start2_ns = now_ns() + 1061;
    configure(start2_ns, 3000, 200, 0, 1);
    write_on_path(REG_SYNC_CTRL, 32'h3, a2, t_on);
    $display("[%0d] sync1_inside_old_pulse: new SYNC1 target %0d ns, old fall %0d ns", cycle,
             start2_ns, start1_ns + 103_000);
    wait_ns(start2_ns + 2 * 3000 + 1000 - now_ns());

    want0.push_back(edge_at(1, start1_ns));
    want0.push_back(edge_at(0, start1_ns + 100_000));
    want1.push_back(edge_at(1, start1_ns + 3000));
    want1.push_back(edge_in(0, a2 + 1));
    for (int n = 0; n < 3; n++) begin
      want0.push_back(edge_at(1, start2_ns + n * 3000));
      want0.push_back(edge_at(0, start2_ns + n * 3000 + 200));
      want1.push_back(edge_at(1, start2_ns + n * 3000));
      want1.push_back(edge_at(0, start2_ns + n * 3000 + 200));
    end
    check_edges("sync1_inside_old_pulse", "SYNC0", edges0, want0);
    check_edges("sync1_inside_old_pulse", "SYNC1", edges1, want1);
    check_reg("sync1_inside_old_pulse", REG_SYNC_STATUS, 32'hFFFF_FFFF, 32'h3);
    check_reg("sync1_inside_old_pulse", REG_SYNC_CTRL, 32'hFFFF_FFFF, 32'h3);
    end_edge_log();
    end_test("sync1_inside_old_pulse", e);
  endtask

  // Writes of SYNC_CTRL with ACT0 clear while a single-shot SYNC1 outlives
  // SYNC0 (specification, SYNC generator, subsection Activation). Each one
  // deactivates SYNC1 whatever it writes: a waiting SYNC1 makes no pulse,
  // and one in its pulse is low with code 0 from the clock after the write.
  // ACT0 and ACT1 then read zero and MODE reads the value written.
  task automatic t_act0_clear_leftover();
    int e;
    longint start_ns;
    longint a1;
    longint a2;
    t96_t t_on;
    logic [31:0] value;
    bit in_pulse;
    string label;
    edge_exp_t want0[$];
    edge_exp_t want1[$];

    begin_test("act0_clear_leftover", e);
    for (int run = 0; run < 4; run++) begin
      value = (run == 1) ? 32'h6 : (run == 2) ? 32'hA : 32'h2;
      in_pulse = (run == 3);
      label = $sformatf("act0_clear_leftover 0x%0h %s", value, in_pulse ? "in pulse" : "waiting");
      $display("[%0d] %s", cycle, label);
      begin_edge_log();
      clear_status();
      want0.delete();
      want1.delete();

      // Single shot, SYNC0 from start to start + 3,000, SYNC1 from start + 6,000
      start_ns = now_ns() + 2000;
      configure(start_ns, 100_000, 3000, 6000, 1);
      write_on_path(REG_SYNC_CTRL, 32'h7, a1, t_on);
      wait_ns(start_ns + (in_pulse ? 7000 : 3400) - now_ns());
      check(!sync0 && sync1 == in_pulse, $sformatf(
            "%s: SYNC0 stopped, SYNC1 %s", label, in_pulse ? "high" : "waiting"));
      check_reg(label, REG_SYNC_STATUS, 32'h3, 32'h2);

      write_on_path(REG_SYNC_CTRL, value, a2, t_on);
      wait_ns(start_ns + 6000 + 3000 + 1000 - now_ns());

      want0.push_back(edge_at(1, start_ns));
      want0.push_back(edge_at(0, start_ns + 3000));
      if (in_pulse) begin
        want1.push_back(edge_at(1, start_ns + 6000));
        want1.push_back(edge_in(0, a2 + 1));
      end
      check_edges(label, "SYNC0", edges0, want0);
      check_edges(label, "SYNC1", edges1, want1);
      check_reg(label, REG_SYNC_STATUS, 32'hFFFF_FFFF, 32'h0);
      check_reg(label, REG_SYNC_CTRL, 32'hFFFF_FFFF, value & 32'hC);
      end_edge_log();
    end
    end_test("act0_clear_leftover", e);
  endtask

  // An acknowledged reactivation with ACT1 while a single-shot SYNC1 of the
  // earlier activation is high, followed by ACK1 (specification, SYNC
  // generator, subsections Activation, SYNC1 and Modes). The write ends the
  // old pulse, so the ACK1 finds SYNC1 low and is ignored, and nothing
  // happens at the old falling target. The new pulses rise at their targets
  // and fall in the clock after each acknowledge.
  task automatic t_ack_reactivate();
    int e;
    longint start1_ns;
    longint start2_ns;
    longint a1;
    longint a2;
    longint c_ack1;
    longint c_ack2;
    longint c_ack3;
    t96_t t_on;
    edge_exp_t want0[$];
    edge_exp_t want1[$];

    begin_test("ack_reactivate", e);
    begin_edge_log();
    clear_status();

    // Single shot, SYNC1 high from start + 2,500 to start + 7,500
    start1_ns = now_ns() + 2000;
    configure(start1_ns, 200_000, 5000, 2500, 1);
    write_on_path(REG_SYNC_CTRL, 32'h7, a1, t_on);
    wait_ns(start1_ns + 5500 - now_ns());
    check(sync1 && !sync0, "SYNC1 high after SYNC0 has stopped");

    // Acknowledged with both outputs, then ACK1
    start2_ns = now_ns() + 1000;
    configure(start2_ns, 4000, 100, 3000, 1);
    write_on_path(REG_SYNC_CTRL, 32'hB, a2, t_on);
    write_on_path(REG_SYNC_CMD, 32'h4, c_ack1, t_on);
    $display("[%0d] ack_reactivate: activation in clock %0d, ACK1 in clock %0d, old fall at %0d ns",
             cycle, a2, c_ack1, start1_ns + 7500);

    // Acknowledge the first two pulses of each output
    wait_ns(start2_ns + 3500 - now_ns());
    check(sync0 && sync1, "both outputs high before the acknowledge");
    write_on_path(REG_SYNC_CMD, 32'h6, c_ack2, t_on);
    wait_ns(start2_ns + 7500 - now_ns());
    check(sync0 && sync1, "both outputs high before the second acknowledge");
    write_on_path(REG_SYNC_CMD, 32'h6, c_ack3, t_on);
    wait_cycles(10);

    want0.push_back(edge_at(1, start1_ns));
    want0.push_back(edge_at(0, start1_ns + 5000));
    want0.push_back(edge_at(1, start2_ns));
    want0.push_back(edge_in(0, c_ack2 + 1));
    want0.push_back(edge_at(1, start2_ns + 4000));
    want0.push_back(edge_in(0, c_ack3 + 1));
    want1.push_back(edge_at(1, start1_ns + 2500));
    want1.push_back(edge_in(0, a2 + 1));
    want1.push_back(edge_at(1, start2_ns + 3000));
    want1.push_back(edge_in(0, c_ack2 + 1));
    want1.push_back(edge_at(1, start2_ns + 7000));
    want1.push_back(edge_in(0, c_ack3 + 1));
    check_edges("ack_reactivate", "SYNC0", edges0, want0);
    check_edges("ack_reactivate", "SYNC1", edges1, want1);
    check_reg("ack_reactivate", REG_SYNC_STATUS, 32'hFFFF_FFFF, 32'h3);
    check_reg("ack_reactivate", REG_SYNC_CTRL, 32'hFFFF_FFFF, 32'hB);
    end_edge_log();
    end_test("ack_reactivate", e);
  endtask

  // A forward step that passes both pending targets, with its strobe in
  // every clock from 4 before to 10 after the compare hit of a SYNC1 rise,
  // cyclic and acknowledged (specification, SYNC generator, subsections Edge
  // timing and Steps). Each output checks its pending target from the new
  // time, the next one after a rise whose compare has hit, so every strobe
  // sets LATE0 and LATE1 and stops both outputs. A rise that reached the
  // output before the strobe clock falls at its end with code 0, and one
  // that would come in the strobe clock or later is dropped. The stand-in
  // holds the results of one output after the strobe, so that each check
  // ends first in one half of the runs.
  task automatic t_step_after_sync1_hit();
    localparam longint CYCLE_NS = 3000;
    localparam longint SHIFT_NS = 700;
    localparam longint STEP_NS = 20_000;
    int e;
    int mode;
    longint start_ns;
    longint target1_ns;
    longint a1;
    longint c_ack;
    longint hit_k;
    longint strobe_k;
    longint k;
    longint pos;
    bit last_point;
    bit rise_kept;
    t96_t t_on;
    t96_t t_k;
    t96_t tick;
    string label;
    edge_exp_t want0[$];
    edge_exp_t want1[$];

    begin_test("step_after_sync1_hit", e);
    tick = t96_t'({1'b1, 32'hE000_0000});
    for (int run = 0; run < 60; run++) begin
      int offset;
      bit sync1_first;
      mode = (run % 30 < 15) ? MODE_CYCLIC : MODE_ACK;
      offset = (run % 15) - 4;
      sync1_first = (run >= 30);
      label = $sformatf(
          "step_after_sync1_hit %s, strobe at hit %0d, %s check ends first",
          (mode == MODE_ACK) ? "acknowledged" : "cyclic",
          offset,
          sync1_first ? "SYNC1" : "SYNC0"
      );

      // Steer the stand-in once it is idle
      while (job_busy[0] || job_busy[1] || seq_req != 0) @(negedge clk);
      steer_on     = 1'b1;
      quick_job[0] = 1'b1;
      quick_job[1] = 1'b1;
      hold0_until  = 0;
      hold1_until  = 0;
      begin_edge_log();
      clear_status();
      want0.delete();
      want1.delete();
      check(trim == 0, "the hit clock is predicted from the nominal tick");

      start_ns = now_ns() + 2000;
      configure(start_ns, CYCLE_NS, 100, SHIFT_NS, 1);
      write_on_path(REG_SYNC_CTRL, {28'h0, 2'(mode), 2'b11}, a1, t_on);
      want0.push_back(edge_at(1, start_ns));
      want1.push_back(edge_at(1, start_ns + SHIFT_NS));
      if (mode == MODE_ACK) begin
        wait_ns(start_ns + 1200 - now_ns());
        write_on_path(REG_SYNC_CMD, 32'h6, c_ack, t_on);
        want0.push_back(edge_in(0, c_ack + 1));
        want1.push_back(edge_in(0, c_ack + 1));
      end else begin
        want0.push_back(edge_at(0, start_ns + 100));
        want1.push_back(edge_at(0, start_ns + SHIFT_NS + 100));
      end
      want0.push_back(edge_at(1, start_ns + CYCLE_NS));
      if (mode != MODE_ACK) want0.push_back(edge_at(0, start_ns + CYCLE_NS + 100));

      // Find the compare hit of the second SYNC1 rise from the time model
      target1_ns = start_ns + CYCLE_NS + SHIFT_NS;
      wait_ns(target1_ns - 300 - now_ns());
      @(negedge clk);
      k   = cycle;
      t_k = time_now;
      while (FINE_EN ? (t_k <= (t96_t'(target1_ns) << 32) - t96_t'(960) * UNIT) :
                       (t_k < (t96_t'(target1_ns) << 32))) begin
        t_k += tick;
        k++;
      end
      hit_k = k;
      pos = longint'(((t96_t'(target1_ns) << 32) - t_k) >> 24) - 450;
      last_point = FINE_EN && (pos / 30 == 16);
      $display("[%0d] %s: hit in clock %0d", cycle, label, hit_k);

      // Land the strobe, and hold the results of the other output for a while
      strobe_k = hit_k + offset;
      while (cycle < strobe_k - 1) @(negedge clk);
      if (sync1_first) hold0_until = strobe_k + 30;
      else hold1_until = strobe_k + 30;
      @(posedge clk);
      step_time(STEP_NS);
      @(negedge clk);
      check(time_step && cycle == strobe_k, $sformatf(
            "%s: strobe in clock %0d, planned %0d", label, cycle, strobe_k));
      wait_cycles(200);

      // The rise leaves the compare at E(k+1), or at E(k+2) on the last grid
      // point, and at E(k) without fine codes
      rise_kept = FINE_EN ? (strobe_k >= hit_k + (last_point ? 3 : 2)) : (strobe_k >= hit_k + 1);
      if (mode == MODE_ACK) want0.push_back(edge_in(0, strobe_k + 1));
      if (rise_kept) begin
        want1.push_back(edge_at(1, target1_ns));
        want1.push_back(edge_in(0, strobe_k + 1));
      end
      check_edges(label, "SYNC0", edges0, want0);
      check_edges(label, "SYNC1", edges1, want1);
      check_reg(label, REG_SYNC_STATUS, 32'hFFFF_FFFF, 32'h0C00);
      check_reg(label, REG_SYNC_CTRL, 32'h3, 32'h0);
      end_edge_log();
      steer_on     = 1'b0;
      quick_job[0] = 1'b0;
      quick_job[1] = 1'b0;
    end
    end_test("step_after_sync1_hit", e);
  endtask

  // Report the operand hold check of the stand-in, which must have compared
  // the operands of some jobs of each source that ran
  task automatic t_operands_held();
    int e;
    begin_test("operands_held", e);
    $display("[%0d] operands compared for %0d SYNC0 and %0d SYNC1 jobs, %0d and %0d skipped",
             cycle, opnd_checked[0], opnd_checked[1], opnd_skipped[0], opnd_skipped[1]);
    check(opnd_checked[0] > 0, "operands of SYNC0 jobs compared");
    check(opnd_checked[1] > 0 || job_count[1] == 0, "operands of SYNC1 jobs compared");
    end_test("operands_held", e);
  endtask

  //--------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------
  string only_test;

  initial begin
    ref0 = new("SYNC0", FINE_EN);
    ref1 = new("SYNC1", FINE_EN);
    $display("tb_sync: SYNC1_EN=%0d FINE_EN=%0d", SYNC1_EN, FINE_EN);
    wait_cycles(5);
    if ($value$plusargs("TEST=%s", only_test)) begin
      t_reset_access();
      if (only_test == "late_first_sync1" && SYNC1_EN) t_late_first_sync1();
      else if (only_test == "last_grid_point" && FINE_EN) t_last_grid_point();
      else if (only_test == "load_while_reported" && SYNC1_EN) t_load_while_reported();
      else if (only_test == "activate_at_old_result" && SYNC1_EN) t_activate_at_old_result();
      else if (only_test == "sync1_width_at_base" && SYNC1_EN) t_sync1_width_at_base();
      else if (only_test == "single_reactivate" && SYNC1_EN) t_single_reactivate();
      else if (only_test == "sync1_inside_old_pulse" && SYNC1_EN) t_sync1_inside_old_pulse();
      else if (only_test == "act0_clear_leftover" && SYNC1_EN) t_act0_clear_leftover();
      else if (only_test == "ack_reactivate" && SYNC1_EN) t_ack_reactivate();
      else if (only_test == "step_after_sync1_hit" && SYNC1_EN) t_step_after_sync1_hit();
      else begin
        failed++;
        $display("unknown test %s, or not built", only_test);
      end
      t_operands_held();
      $display("%0d checks, %0d errors, %0d SYNC0 jobs, %0d SYNC1 jobs", checks, errors,
               job_count[0], job_count[1]);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0 || errors != 0) $fatal(1, "tb_sync failed");
      $finish;
    end
    t_reset_access();
    t_cyclic("cyclic", 12, 0);
    t_cyclic("cyclic_trimmed", 12, 1);
    t_single();
    t_ack();
    t_refusals();
    t_start_rewrite();
    t_reactivate();
    t_update();
    t_steps_inside();
    if (SYNC1_EN) begin
      t_sync1("sync1_shift", 1500, 1);
      t_sync1("sync1_multiple", 0, 3);
      t_step_both_late();
    end
    t_reset_mid_pulse();
    t_jitter();
    t_far_start();
    t_steps_beyond();
    t_operands_held();
    $display("%0d checks, %0d errors, %0d SYNC0 jobs, %0d SYNC1 jobs", checks, errors,
             job_count[0], job_count[1]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "tb_sync failed");
    $finish;
  end

endmodule
