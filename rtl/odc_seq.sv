// Otley-DC arithmetic sequencer

module odc_seq
  import odc_pkg::*;
  import odc_seq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic      [NUM_JOBS-1:0] i_req,
    output logic      [NUM_JOBS-1:0] o_gnt,
    input  seq_opnd_t [NUM_JOBS-1:0] i_opnd,
    output seq_res_t                 o_res
);

  // Word split of a timestamp: low op {ns[31:0], frac}, high op ns[63:32]
  localparam int LO_W = TS32_W;
  localparam int HI_W = TS_W - TS32_W;
  localparam int PHASE_W = 11;
  localparam int JOB_W = $bits(job_e);

  // Range limits on results, as bit positions of a timestamp
  localparam int RANGE_BIT = 31;
  localparam int GUARD_BIT = $clog2(SYNC_GUARD_NS) + TS_FRAC_W;
  localparam int WINDOW_BIT = SYNC_WINDOW_NS_W - 1 + TS_FRAC_W;

  // Phase-code corrections, latency*480 + 30*code + 15 in 2^-8 ns
  typedef logic [15:0][PHASE_W-1:0] phase_table_t;

  function automatic phase_table_t phase_table(input int latency);
    for (int code = 0; code < 16; code++) begin
      phase_table[code] = PHASE_W'(latency * TICK_TS + FINE_STEP_TS * code + HALF_STEP_TS);
    end
  endfunction

  localparam phase_table_t SOF_PHASE = phase_table(SOF_LATENCY);
  localparam phase_table_t LATCH_PHASE = phase_table(LATCH_LATENCY);

  // Operand bits each job uses
  function automatic seq_opnd_t opnd_mask(input job_e job);
    opnd_mask = '0;
    unique case (job)
      JOB_FRAME: begin
        opnd_mask.a = '1;
        opnd_mask.b[31:0] = '1;
        opnd_mask.c[TS_W-1:TS_FRAC_W] = '1;
        opnd_mask.code = '1;
      end
      JOB_TDIFF: begin
        opnd_mask.a = '1;
        opnd_mask.b = '1;
        opnd_mask.mode[0] = 1'b1;
      end
      JOB_OFS: begin
        opnd_mask.a[TS_W-1:TS_FRAC_W] = '1;
        opnd_mask.b[TS_W-1:TS_FRAC_W] = '1;
      end
      JOB_PORT1, JOB_PORT2, JOB_PORT3: begin
        opnd_mask.a[LO_W-1:0] = '1;
        opnd_mask.b[LO_W-1:0] = '1;
        opnd_mask.c[31:0] = '1;
        opnd_mask.d[LO_W-1:TS_FRAC_W] = '1;
        opnd_mask.code = '1;
        opnd_mask.mode[0] = 1'b1;
      end
      JOB_LATCH0, JOB_LATCH1, JOB_LATCH2, JOB_LATCH3: begin
        opnd_mask.a = '1;
        opnd_mask.code = '1;
      end
      JOB_SYNC0, JOB_SYNC1: begin
        opnd_mask.a = '1;
        opnd_mask.b = '1;
        opnd_mask.c = '1;
        opnd_mask.d = '1;
        opnd_mask.mode[0] = 1'b1;
      end
      default: opnd_mask = '0;
    endcase
  endfunction

  // Written as comparisons, so no tool turns it into a ROM with state
  function automatic cls_e job_class(input job_e job);
    if (job == JOB_FRAME) begin
      job_class = CLS_FRAME;
    end else if (job == JOB_TDIFF) begin
      job_class = CLS_TDIFF;
    end else if (job == JOB_OFS) begin
      job_class = CLS_OFS;
    end else if (job inside {JOB_PORT1, JOB_PORT2, JOB_PORT3}) begin
      job_class = CLS_PORT;
    end else if (job inside {JOB_LATCH0, JOB_LATCH1, JOB_LATCH2, JOB_LATCH3}) begin
      job_class = CLS_LATCH;
    end else begin
      job_class = CLS_SYNC;
    end
  endfunction

  // Arbiter state and decoder state
  logic  [NUM_JOBS-1:0] after_r;
  logic                 active_r;
  logic  [  STEP_W-1:0] step_r;
  cls_e                 cls_r;
  job_e                 job_r;

  // Operand registers
  logic  [    TS_W-1:0] a_r;
  logic  [    TS_W-1:0] b_r;
  logic  [    TS_W-1:0] c_r;
  logic  [    TS_W-1:0] d_r;
  logic  [ PHASE_W-1:0] phase_r;
  logic                 mode_r;

  // Execute stage
  logic                 x_valid_r;
  uop_t                 x_op_r;
  logic  [    LO_W-1:0] sum_r;
  logic                 carry_r;
  logic  [    LO_W-1:0] prev_r;

  // Result stage
  logic                 w_valid_r;
  job_e                 w_job_r;
  logic  [         1:0] w_sel_r;
  logic                 w_last_r;
  fmt_e                 w_fmt_r;
  flag_e                w_flag_r;

  // Round-robin order of the sources. The time difference must follow the frame job
  // directly, whatever the job numbering, because the time bound relies on it.
  localparam job_e ROUND_ORDER[NUM_JOBS] = '{
      JOB_FRAME,
      JOB_TDIFF,
      JOB_OFS,
      JOB_PORT1,
      JOB_PORT2,
      JOB_PORT3,
      JOB_LATCH0,
      JOB_LATCH1,
      JOB_LATCH2,
      JOB_LATCH3,
      JOB_SYNC0,
      JOB_SYNC1
  };

  // Round-robin pick in that order, starting after the last grant
  logic [NUM_JOBS-1:0] slot_req;
  logic [NUM_JOBS-1:0] req_after;
  logic [NUM_JOBS-1:0] neg_after;
  logic [NUM_JOBS-1:0] neg_all;
  logic [NUM_JOBS-1:0] slot_pick;
  logic [NUM_JOBS-1:0] pick_after;
  logic [NUM_JOBS-1:0] pick;
  logic                grant;
  logic [   JOB_W-1:0] pick_job;
  logic                pick_mode;

  always_comb begin
    for (int s = 0; s < NUM_JOBS; s++) begin
      slot_req[s] = i_req[ROUND_ORDER[s]];
    end
  end

  assign req_after = slot_req & after_r;
  assign neg_after = ~req_after + 1'b1;
  assign neg_all   = ~slot_req + 1'b1;

  always_comb begin
    if (|req_after) begin
      slot_pick  = req_after & neg_after;
      pick_after = (req_after | neg_after) ^ slot_pick;
    end else begin
      slot_pick  = slot_req & neg_all;
      pick_after = (slot_req | neg_all) ^ slot_pick;
    end
  end

  always_comb begin
    pick = '0;
    for (int s = 0; s < NUM_JOBS; s++) begin
      pick[ROUND_ORDER[s]] = slot_pick[s];
    end
  end

  // Grant only while no program is decoding
  assign grant = i_rst_n & ~active_r & (|i_req);
  assign o_gnt = grant ? pick : '0;

  // Encode the picked source
  always_comb begin
    pick_job = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (pick[j]) begin
        pick_job = pick_job | JOB_W'(j);
      end
    end
  end

  // Capture the used operand bits of the picked source
  seq_opnd_t               capture;
  logic      [PHASE_W-1:0] capture_phase;

  always_comb begin
    capture = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (pick[j]) begin
        capture = capture | (i_opnd[j] & opnd_mask(job_e'(j)));
      end
    end
  end

  // Look up the phase-code correction of the picked source
  always_comb begin
    if (job_class(job_e'(pick_job)) == CLS_LATCH) begin
      capture_phase = LATCH_PHASE[capture.code];
    end else begin
      capture_phase = SOF_PHASE[capture.code];
    end
  end

  assign pick_mode = capture.mode[0];

  // Decode the next micro-op
  cls_e              dec_cls;
  logic              dec_mode;
  logic [STEP_W-1:0] dec_step;
  uop_t              dec_op;
  logic              dec_valid;

  always_comb begin
    if (active_r) begin
      dec_cls  = cls_r;
      dec_mode = mode_r;
      dec_step = step_r;
    end else begin
      dec_cls  = job_class(job_e'(pick_job));
      dec_mode = pick_mode;
      dec_step = '0;
    end
    dec_valid = active_r | grant;
  end

  odc_seq_table u_table (
      .i_cls (dec_cls),
      .i_mode(dec_mode),
      .i_step(dec_step),
      .o_op  (dec_op)
  );

  // Sequencer control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r   <= '0;
      active_r  <= 1'b0;
      step_r    <= '0;
      cls_r     <= CLS_FRAME;
      job_r     <= JOB_FRAME;
      x_valid_r <= 1'b0;
    end else begin
      active_r  <= dec_valid & ~dec_op.last;
      x_valid_r <= dec_valid;
      if (grant) begin
        after_r <= pick_after;
        step_r  <= STEP_W'(1);
        cls_r   <= dec_cls;
        job_r   <= job_e'(pick_job);
      end else if (active_r) begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  // Micro-op of the execute stage, qualified by x_valid_r
  // The operand selects are also kept decoded, one register per source word, to
  // take the select decode and its fan-out off the adder path.
  logic [3:0] y_pick_r;
  always_ff @(posedge i_clk) begin
    x_op_r      <= dec_op;
    y_pick_r[0] <= dec_op.y_sel == Y_B;
    y_pick_r[1] <= dec_op.y_sel == Y_C;
    y_pick_r[2] <= dec_op.y_sel == Y_D;
    y_pick_r[3] <= dec_op.y_sel == Y_PHASE;
  end

  // Execute
  logic [LO_W-1:0] x_in;
  logic [LO_W-1:0] y_in;
  logic [LO_W-1:0] y_eff;
  logic            carry_in;
  logic [LO_W-1:0] sum;
  logic            carry_out;

  always_comb begin
    if (x_op_r.x_sum) begin
      x_in = sum_r;
    end else if (x_op_r.hi) begin
      x_in = LO_W'(a_r[TS_W-1:LO_W]);
    end else begin
      x_in = a_r[LO_W-1:0];
    end

    y_in = ({LO_W{y_pick_r[0]}} & (x_op_r.hi ? LO_W'(b_r[TS_W-1:LO_W]) : b_r[LO_W-1:0]))
        | ({LO_W{y_pick_r[1]}} & (x_op_r.hi ? LO_W'(c_r[TS_W-1:LO_W]) : c_r[LO_W-1:0]))
        | ({LO_W{y_pick_r[2]}} & (x_op_r.hi ? LO_W'(d_r[TS_W-1:LO_W]) : d_r[LO_W-1:0]))
        | ({LO_W{y_pick_r[3]}} & LO_W'(phase_r));

    y_eff = x_op_r.sub ? ~y_in : y_in;
    carry_in = x_op_r.hi ? carry_r : x_op_r.sub;
    {carry_out, sum} = {1'b0, x_in} + {1'b0, y_eff} + (LO_W + 1)'(carry_in);
  end

  // Operand capture at the grant, or a kept sum
  always_ff @(posedge i_clk) begin
    if (grant) begin
      a_r     <= capture.a;
      b_r     <= capture.b;
      c_r     <= capture.c;
      d_r     <= capture.d;
      phase_r <= capture_phase;
      mode_r  <= capture.mode[0];
    end else if (x_valid_r && x_op_r.wr_a) begin
      if (x_op_r.hi) begin
        a_r[TS_W-1:LO_W] <= sum[HI_W-1:0];
      end else begin
        a_r[LO_W-1:0] <= sum;
      end
    end
  end

  // Sum, carry and the previous sum, and the tag of the result stage
  always_ff @(posedge i_clk) begin
    sum_r    <= sum;
    carry_r  <= carry_out;
    prev_r   <= sum_r;
    w_job_r  <= job_r;
    w_sel_r  <= x_op_r.sel;
    w_last_r <= x_op_r.last;
    w_fmt_r  <= x_op_r.fmt;
    w_flag_r <= x_op_r.flag;
  end

  // Result valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else begin
      w_valid_r <= x_valid_r & x_op_r.emit;
    end
  end

  // Assemble the result from registered sums
  logic            extend;
  logic [TS_W-1:0] value;
  logic            range_out;
  logic            late;
  logic            in_window;

  always_comb begin
    unique case (w_fmt_r)
      FMT_SIGN: extend = sum_r[LO_W-1];
      FMT_BORROW: extend = ~carry_r;
      default: extend = 1'b0;
    endcase
    if (w_fmt_r == FMT_WIDE) begin
      value = {sum_r[HI_W-1:0], prev_r};
    end else begin
      value = {{HI_W{extend}}, sum_r};
    end
  end

  // Range checks on the registered result
  assign range_out = ~(&value[TS_W-1:RANGE_BIT]) & (|value[TS_W-1:RANGE_BIT]);
  assign late = value[TS_W-1] | ~(|value[TS_W-2:GUARD_BIT]);
  assign in_window = ~late & ~(|value[TS_W-2:WINDOW_BIT]);

  always_comb begin
    o_res.valid = w_valid_r & i_rst_n;
    o_res.job   = w_job_r;
    o_res.sel   = w_sel_r;
    o_res.last  = w_last_r;
    o_res.value = value;
    unique case (w_flag_r)
      FLAG_RANGE: o_res.flag = {1'b0, range_out};
      FLAG_SYNC: o_res.flag = {in_window, late};
      default: o_res.flag = 2'b00;
    endcase
  end

`ifndef SYNTHESIS

  // Source bookkeeping for the checks
  logic [NUM_JOBS-1:0]      sva_busy_r;
  logic [NUM_JOBS-1:0][5:0] sva_age_r;
  logic [NUM_JOBS-1:0]      sva_done;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      sva_done[j] = o_res.valid & o_res.last & (o_res.job == job_e'(j));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_busy_r <= '0;
      sva_age_r  <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (o_gnt[j]) begin
          sva_busy_r[j] <= 1'b1;
        end else if (sva_done[j]) begin
          sva_busy_r[j] <= 1'b0;
        end
        if (sva_done[j]) begin
          sva_age_r[j] <= '0;
        end else if ((i_req[j] || sva_busy_r[j]) && sva_age_r[j] != '1) begin
          sva_age_r[j] <= sva_age_r[j] + 1'b1;
        end
      end
    end
  end

  // Grants go to requesters, one at a time, never during reset
  a_gnt_req :
  assert property (@(posedge i_clk) (o_gnt & ~i_req) == '0);
  a_gnt_one :
  assert property (@(posedge i_clk) $onehot0(o_gnt));
  a_gnt_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_gnt == '0 && !o_res.valid);

  // Results belong to granted jobs
  a_res_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res.valid |-> sva_busy_r[o_res.job]);

  // A capture never meets a kept sum
  a_capture_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> !(x_valid_r && x_op_r.wr_a));

  // The decoder runs the program of its job, and the mask covers the slots after the last grant
  a_program_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> cls_r == job_class(job_r));
  a_mask_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((after_r << 1) | after_r) == after_r && !after_r[0]);

  // Every program issues a result before it ends
  a_last_emits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x_valid_r && x_op_r.last |-> x_op_r.emit);

  // Sources keep one job each and hold the request until the grant
  a_src_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req & sva_busy_r) == '0);

  generate
    for (genvar j = 0; j < NUM_JOBS; j++) begin : g_job_checks
      a_src_hold :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_req[j] && !o_gnt[j] |=> i_req[j] || !i_rst_n);

      // Last result within the budget, counting the request clock as the first
      a_budget :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_age_r[j] < 6'(SEQ_BUDGET));
    end
  endgenerate

`endif

endmodule
