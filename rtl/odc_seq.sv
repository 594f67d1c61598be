// Otley-DC arithmetic sequencer

module odc_seq
  import odc_pkg::*;
  import odc_seq_pkg::*;
#(
    parameter bit GBE_EN  = 1'b1,
    parameter bit RING_EN = 1'b1
) (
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
  localparam int PHASE_W = 12;
  localparam int JOB_W = $bits(job_e);
  localparam int HOLD_W = HI_W;

  // Range limits on results, as bit positions of a timestamp
  localparam int RANGE_BIT = 31;
  localparam int GUARD_BIT = $clog2(SYNC_GUARD_NS) + TS_FRAC_W;
  localparam int WINDOW_BIT = SYNC_WINDOW_NS_W - 1 + TS_FRAC_W;

  // Phase-code corrections, latency*480 + 30*code + 15 in 2^-8 ns
  typedef logic [2**CODE_W-1:0][PHASE_W-1:0] phase_table_t;

  function automatic phase_table_t phase_table(input int latency);
    for (int code = 0; code < 2 ** CODE_W; code++) begin
      phase_table[code] = PHASE_W'(latency * TICK_TS + FINE_STEP_TS * code + HALF_STEP_TS);
    end
  endfunction

  localparam phase_table_t SOF_PHASE = phase_table(SOF_LATENCY);
  localparam phase_table_t LATCH_PHASE = phase_table(LATCH_LATENCY);

  // Gigabit corrections, 4*480 + 16*code + 8, with codes past the last tap
  // taken as the last tap
  typedef logic [2**SOF_CODE_W-1:0][PHASE_W-1:0] gbe_table_t;

  function automatic gbe_table_t gbe_table();
    for (int code = 0; code < 2 ** SOF_CODE_W; code++) begin
      gbe_table[code] = PHASE_W'(SOF_LATENCY_GBE * TICK_TS + GBE_HALF_STEP_TS +
                                 GBE_STEP_TS * (code > GBE_CODE_MAX ? GBE_CODE_MAX : code));
    end
  endfunction

  localparam gbe_table_t GBE_PHASE = gbe_table();

  // Correction of a start of frame at its own speed
  function automatic logic [PHASE_W-1:0] sof_phase(input logic gbe,
                                                    input logic [SOF_CODE_W-1:0] code);
    if (GBE_EN && gbe) begin
      sof_phase = GBE_PHASE[code];
    end else begin
      sof_phase = SOF_PHASE[code[CODE_W-1:0]];
    end
  endfunction

  // Operand bits each job reads. The high words of a, b and c that a job
  // needs after its grant clock are held in A from the grant.
  function automatic seq_opnd_t opnd_mask(input job_e job);
    opnd_mask = '0;
    unique case (job)
      JOB_FRAME: begin
        opnd_mask.a = '1;
        opnd_mask.b[HOLD_W-1:0] = '1;
        opnd_mask.c[TS_W-1:TS_FRAC_W] = '1;
        opnd_mask.gbe = GBE_EN;
        opnd_mask.code = '1;
      end
      JOB_TDIFF: begin
        opnd_mask.a = '1;
        opnd_mask.b = '1;
        opnd_mask.mode[0] = 1'b1;
      end
      JOB_PORT1, JOB_PORT2, JOB_PORT3: begin
        opnd_mask.a[LO_W-1:0] = '1;
        opnd_mask.b[LO_W-1:0] = '1;
        opnd_mask.c[HOLD_W-1:0] = '1;
        opnd_mask.d[LO_W-1:TS_FRAC_W] = '1;
        opnd_mask.gbe = GBE_EN;
        opnd_mask.code = '1;
        opnd_mask.mode[0] = 1'b1;
        opnd_mask.rev = RING_EN;
      end
      JOB_LATCH0, JOB_LATCH1, JOB_LATCH2, JOB_LATCH3: begin
        opnd_mask.a = '1;
        opnd_mask.code[CODE_W-1:0] = '1;
      end
      JOB_SYNC0, JOB_SYNC1: begin
        opnd_mask.a = '1;
        opnd_mask.b[LO_W-1:0] = '1;
        opnd_mask.c[HOLD_W-1:0] = '1;
        opnd_mask.d = '1;
        opnd_mask.mode[0] = 1'b1;
      end
      default: opnd_mask = '0;
    endcase
  endfunction

  // Operand bits a job reads after its grant clock, straight from its source
  function automatic seq_opnd_t late_mask(input job_e job);
    late_mask = '0;
    unique case (job)
      JOB_FRAME: late_mask.c[TS_W-1:TS_FRAC_W] = '1;
      JOB_PORT1, JOB_PORT2, JOB_PORT3: begin
        late_mask.b[LO_W-1:0] = '1;
        late_mask.d[LO_W-1:TS_FRAC_W] = '1;
      end
      JOB_SYNC0, JOB_SYNC1: late_mask.d = '1;
      default: late_mask = '0;
    endcase
  endfunction

  // Written as comparisons, so no tool turns it into a ROM with state
  function automatic cls_e job_class(input job_e job);
    if (job == JOB_FRAME) begin
      job_class = CLS_FRAME;
    end else if (job == JOB_TDIFF) begin
      job_class = CLS_TDIFF;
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
  logic                 mode_r;

  // Kept sums, and the words held from the grant
  logic  [    TS_W-1:0] a_r;

  // Execute stage, adder inputs registered at issue
  logic                 x_valid_r;
  uop_t                 x_op_r;
  logic  [    LO_W-1:0] x_r;
  logic  [    LO_W-1:0] y_r;
  logic                 carry_in_r;

  // Result stage
  logic                 w_valid_r;
  job_e                 w_job_r;
  logic  [   SEL_W-1:0] w_sel_r;
  logic                 w_last_r;
  flag_e                w_flag_r;
  logic  [    LO_W-1:0] w_lo_r;
  logic  [    HI_W-1:0] w_hi_r;

  // Round-robin order of the sources. The time difference must follow the frame job
  // directly, whatever the job numbering, because the time bound relies on it.
  localparam job_e ROUND_ORDER[NUM_JOBS] = '{
      JOB_FRAME,
      JOB_TDIFF,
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

  // Slots below each slot that hold a set bit, as a prefix OR of log depth
  function automatic logic [NUM_JOBS-1:0] set_below(input logic [NUM_JOBS-1:0] bits);
    logic [NUM_JOBS-1:0] span;
    span = bits;
    for (int level = 0; (1 << level) < NUM_JOBS; level++) begin
      span = span | (span << (1 << level));
    end
    set_below = span << 1;
  endfunction

  // Round-robin pick in that order: the lowest request after the last grant,
  // or the lowest of all. The slots above the pick are the next mask.
  logic [NUM_JOBS-1:0] slot_req;
  logic [NUM_JOBS-1:0] req_after;
  logic [NUM_JOBS-1:0] below_after;
  logic [NUM_JOBS-1:0] below_all;
  logic [NUM_JOBS-1:0] slot_pick;
  logic [NUM_JOBS-1:0] pick_after;
  logic [NUM_JOBS-1:0] pick;
  logic                grant;

  always_comb begin
    for (int s = 0; s < NUM_JOBS; s++) begin
      slot_req[s] = i_req[ROUND_ORDER[s]];
    end
  end

  assign req_after   = slot_req & after_r;
  assign below_after = set_below(req_after);
  assign below_all   = set_below(slot_req);

  always_comb begin
    if (|req_after) begin
      slot_pick  = req_after & ~below_after;
      pick_after = below_after;
    end else begin
      slot_pick  = slot_req & ~below_all;
      pick_after = below_all;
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

  // Encode the picked source and its program, each bit an OR of picks
  logic [JOB_W-1:0] pick_job;
  logic [$bits(cls_e)-1:0] pick_cls;

  always_comb begin
    pick_job = '0;
    pick_cls = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (pick[j]) begin
        pick_job = pick_job | JOB_W'(j);
        pick_cls = pick_cls | job_class(job_e'(j));
      end
    end
  end

  // Operands read in the grant clock come from the picked source, and those
  // read later from the running job
  seq_opnd_t                opnd;
  seq_opnd_t                opnd_late;
  logic      [  HOLD_W-1:0] opnd_hold;
  logic      [NUM_JOBS-1:0] running;

  always_comb begin
    running = NUM_JOBS'(1) << job_r;
    opnd = '0;
    opnd_late = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (pick[j]) begin
        opnd = opnd | (i_opnd[j] & opnd_mask(job_e'(j)) & ~late_mask(job_e'(j)));
      end
      if (running[j]) begin
        opnd_late = opnd_late | (i_opnd[j] & late_mask(job_e'(j)));
      end
    end
  end

  // Pick the word that A[71:40] holds from the grant: the high word of b for
  // the time difference, b[31:0] for the frame job, and c[31:0] for the others
  always_comb begin
    if (pick[JOB_TDIFF]) begin
      opnd_hold = opnd.b[TS_W-1:LO_W];
    end else if (pick[JOB_FRAME]) begin
      opnd_hold = opnd.b[HOLD_W-1:0];
    end else begin
      opnd_hold = opnd.c[HOLD_W-1:0];
    end
  end

  // Decode the next micro-op
  cls_e              dec_cls;
  logic              dec_mode;
  logic              dec_rev;
  logic [STEP_W-1:0] dec_step;
  uop_t              dec_op;
  logic              dec_valid;

  always_comb begin
    if (active_r) begin
      dec_cls  = cls_r;
      dec_mode = mode_r;
      dec_step = step_r;
    end else begin
      dec_cls  = cls_e'(pick_cls);
      dec_mode = opnd.mode[0];
      dec_step = '0;
    end
    dec_valid = active_r | grant;
  end

  // Keep the orientation of a port job from its grant
  if (RING_EN) begin : g_rev
    logic rev_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rev_r <= 1'b0;
      end else if (grant) begin
        rev_r <= opnd.rev;
      end
    end

    assign dec_rev = active_r ? rev_r : opnd.rev;
  end else begin : g_no_rev
    assign dec_rev = 1'b0;
  end

  odc_seq_table u_table (
      .i_cls (dec_cls),
      .i_mode(dec_mode),
      .i_step(dec_step),
      .o_op  (dec_op)
  );

  // Reverse the loop difference of a port job. Its op that subtracts b takes
  // no carry-in and gives t_k - b - 1, and the op after it inverts that sum as
  // it is forwarded, which is (b - t_k) mod 2^40. No other job has rev set.
  logic rev_no_carry;
  logic rev_invert;

  assign rev_no_carry = dec_rev && dec_op.y_sel == Y_B;
  assign rev_invert   = dec_rev && dec_op.x_sel == X_SUM;

  // Sequencer control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r   <= '0;
      active_r  <= 1'b0;
      step_r    <= '0;
      cls_r     <= CLS_FRAME;
      job_r     <= JOB_FRAME;
      mode_r    <= 1'b0;
      x_valid_r <= 1'b0;
    end else begin
      active_r  <= dec_valid & ~dec_op.last;
      x_valid_r <= dec_valid;
      if (grant) begin
        after_r <= pick_after;
        step_r  <= STEP_W'(1);
        cls_r   <= dec_cls;
        job_r   <= job_e'(pick_job);
        mode_r  <= dec_mode;
      end else if (active_r) begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  // A after this clock. A grant loads the high word of a into A[39:0] and the
  // held word into A[71:40], and a kept sum lands in its half.
  logic [TS_W-1:0] a_nxt;
  logic [LO_W-1:0] sum;
  logic            carry_out;

  always_comb begin
    a_nxt = a_r;
    if (grant) begin
      a_nxt = {opnd_hold, LO_W'(opnd.a[TS_W-1:LO_W])};
    end else if (x_valid_r && x_op_r.wr_a) begin
      if (x_op_r.hi) begin
        a_nxt[TS_W-1:LO_W] = sum[HI_W-1:0];
      end else begin
        a_nxt[LO_W-1:0] = sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    a_r <= a_nxt;
  end

  // Form the second adder input of the first op for every source before the
  // pick, so that the phase table, the mode and the micro-program table stay
  // off the grant path. The first op subtracts the phase-code correction or b,
  // except for SYNC, which adds b unless mode[0] skips it.
  logic [LO_W-1:0] y_first;
  logic            sub_first;

  always_comb begin
    y_first = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (pick[j]) begin
        unique case (job_class(job_e'(j)))
          CLS_LATCH: y_first = y_first | ~LO_W'(LATCH_PHASE[i_opnd[j].code[CODE_W-1:0]]);
          CLS_FRAME, CLS_PORT: y_first = y_first | ~LO_W'(sof_phase(i_opnd[j].gbe, i_opnd[j].code));
          CLS_SYNC: y_first = y_first | (i_opnd[j].b[LO_W-1:0] & {LO_W{~i_opnd[j].mode[0]}});
          default: y_first = y_first | ~i_opnd[j].b[LO_W-1:0];
        endcase
      end
    end
    sub_first = ~(|pick[JOB_SYNC1:JOB_SYNC0]);
  end

  // Select the adder inputs of the later ops, so the execute stage is a plain
  // add of registers. X_KEEP reads A with the sum of the executing op
  // forwarded, X_HOLD reads A as the grant left it.
  logic [LO_W-1:0] x_nxt;
  logic [LO_W-1:0] y_word;
  logic [LO_W-1:0] y_nxt;
  logic            carry_in_nxt;

  always_comb begin
    unique case (dec_op.y_sel)
      Y_B: y_word = opnd_late.b[LO_W-1:0];
      Y_C: y_word = dec_op.hi ? LO_W'(opnd_late.c[TS_W-1:LO_W]) : opnd_late.c[LO_W-1:0];
      Y_D: y_word = dec_op.hi ? LO_W'(opnd_late.d[TS_W-1:LO_W]) : opnd_late.d[LO_W-1:0];
      Y_HOLD: y_word = LO_W'(a_r[TS_W-1:LO_W]);
      default: y_word = '0;
    endcase

    if (!active_r) begin
      x_nxt        = opnd.a[LO_W-1:0];
      y_nxt        = y_first;
      carry_in_nxt = sub_first;
    end else begin
      unique case (dec_op.x_sel)
        X_HOLD: x_nxt = a_r[LO_W-1:0];
        X_SUM: x_nxt = rev_invert ? ~sum : sum;
        default: x_nxt = dec_op.hi ? LO_W'(a_nxt[TS_W-1:LO_W]) : a_nxt[LO_W-1:0];
      endcase
      y_nxt = dec_op.sub ? ~y_word : y_word;
      carry_in_nxt = dec_op.hi ? carry_out : dec_op.sub & ~rev_no_carry;
    end
  end

  always_ff @(posedge i_clk) begin
    x_op_r     <= dec_op;
    x_r        <= x_nxt;
    y_r        <= y_nxt;
    carry_in_r <= carry_in_nxt;
  end

  // Execute
  assign {carry_out, sum} = add_tree(x_r, y_r, carry_in_r);

  // Format the result. Every low op leaves its sum in the low word, and a high
  // op keeps it there, so a wide result is the high sum over the low sum of the
  // op before it. A low result extends its own sum.
  logic extend;
  always_comb begin
    unique case (x_op_r.fmt)
      FMT_SIGN: extend = sum[LO_W-1];
      FMT_BORROW: extend = ~carry_out;
      default: extend = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    w_job_r  <= job_r;
    w_sel_r  <= x_op_r.sel;
    w_last_r <= x_op_r.last;
    w_flag_r <= x_op_r.flag;
    if (x_op_r.hi) begin
      w_hi_r <= sum[HI_W-1:0];
    end else begin
      w_lo_r <= sum;
      w_hi_r <= {HI_W{extend}};
    end
  end

  // Result valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else begin
      w_valid_r <= x_valid_r & x_op_r.emit;
    end
  end

  logic [TS_W-1:0] value;
  logic            range_out;
  logic            late;
  logic            in_window;

  assign value = {w_hi_r, w_lo_r};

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
  // verilator coverage_off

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

  // Track the spacing of new frame and time-difference requests. A pair closer
  // than the budget blocks the spaced bound for three budgets.
  logic       sva_frame_held_r;
  logic       sva_tdiff_held_r;
  logic       sva_new_frame;
  logic       sva_new_tdiff;
  logic [5:0] sva_since_frame_r;
  logic [5:0] sva_since_tdiff_r;
  logic [7:0] sva_unspaced_r;
  logic       sva_close_pair;

  assign sva_new_frame = i_req[JOB_FRAME] & ~sva_frame_held_r;
  assign sva_new_tdiff = i_req[JOB_TDIFF] & ~sva_tdiff_held_r;
  assign sva_close_pair = (sva_new_frame && sva_new_tdiff) ||
      (sva_new_frame && sva_since_tdiff_r < 6'(SEQ_BUDGET)) ||
      (sva_new_tdiff && sva_since_frame_r < 6'(SEQ_BUDGET));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_frame_held_r  <= 1'b0;
      sva_tdiff_held_r  <= 1'b0;
      sva_since_frame_r <= 6'(SEQ_BUDGET);
      sva_since_tdiff_r <= 6'(SEQ_BUDGET);
      sva_unspaced_r    <= '0;
    end else begin
      sva_frame_held_r <= i_req[JOB_FRAME] & ~o_gnt[JOB_FRAME];
      sva_tdiff_held_r <= i_req[JOB_TDIFF] & ~o_gnt[JOB_TDIFF];
      if (sva_new_frame) begin
        sva_since_frame_r <= 6'd1;
      end else if (sva_since_frame_r < 6'(SEQ_BUDGET)) begin
        sva_since_frame_r <= sva_since_frame_r + 1'b1;
      end
      if (sva_new_tdiff) begin
        sva_since_tdiff_r <= 6'd1;
      end else if (sva_since_tdiff_r < 6'(SEQ_BUDGET)) begin
        sva_since_tdiff_r <= sva_since_tdiff_r + 1'b1;
      end
      if (sva_close_pair) begin
        sva_unspaced_r <= 8'(3 * SEQ_BUDGET);
      end else if (sva_unspaced_r != '0) begin
        sva_unspaced_r <= sva_unspaced_r - 1'b1;
      end
    end
  end

  // Operand bits that a source holds after the grant clock for a later read.
  // The offset in force (c of the frame job, d of the port jobs) is left out,
  // because a register write can change it in any clock and the port latches
  // flag a measurement whose jobs could read it across such a write.
  function automatic seq_opnd_t held_mask(input job_e job);
    held_mask = late_mask(job);
    if (job == JOB_FRAME) begin
      held_mask.c = '0;
    end else if (job inside {JOB_PORT1, JOB_PORT2, JOB_PORT3}) begin
      held_mask.d = '0;
    end
  endfunction

  // Operands of the running job as they stood in its grant clock
  seq_opnd_t sva_opnd_r;

  always_ff @(posedge i_clk) begin
    if (grant) begin
      sva_opnd_r <= '0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (pick[j]) begin
          sva_opnd_r <= i_opnd[j] & held_mask(job_e'(j));
        end
      end
    end
  end

  // Grants go to requesters, one at a time
  a_gnt_req :
  assert property (@(posedge i_clk) (o_gnt & ~i_req) == '0);
  a_gnt_one :
  assert property (@(posedge i_clk) $onehot0(o_gnt));

  // Note the first clock after a reset and the grant it must give
  logic                sva_run_q;
  logic [NUM_JOBS-1:0] sva_first_pick;

  always_ff @(posedge i_clk) begin
    sva_run_q <= i_rst_n;
  end

  always_comb begin
    sva_first_pick = '0;
    for (int s = NUM_JOBS - 1; s >= 0; s--) begin
      if (i_req[ROUND_ORDER[s]]) begin
        sva_first_pick = '0;
        sva_first_pick[ROUND_ORDER[s]] = 1'b1;
      end
    end
  end

  // A grant starts a job only at a source with none open
  a_gnt_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & sva_busy_r) == '0);

  // Results belong to granted jobs
  a_res_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res.valid |-> sva_busy_r[o_res.job]);

  // Form the first op of a job from the source as the table gives it
  logic [PHASE_W-1:0] sva_phase;
  logic [   LO_W-1:0] sva_y_first;

  always_comb begin
    if (|pick[JOB_LATCH3:JOB_LATCH0]) begin
      sva_phase = LATCH_PHASE[opnd.code[CODE_W-1:0]];
    end else if (opnd.gbe) begin
      sva_phase = GBE_PHASE[opnd.code];
    end else begin
      sva_phase = SOF_PHASE[opnd.code[CODE_W-1:0]];
    end
    unique case (dec_op.y_sel)
      Y_PHASE: sva_y_first = LO_W'(sva_phase);
      Y_B: sva_y_first = opnd.b[LO_W-1:0];
      default: sva_y_first = '0;
    endcase
    if (dec_op.sub) begin
      sva_y_first = ~sva_y_first;
    end
  end

  a_later_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> dec_op.x_sel != X_OPND && dec_op.y_sel != Y_PHASE);

  // A capture never meets a kept sum
  a_capture_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> !(x_valid_r && x_op_r.wr_a));

  // The decoder runs the program of its job, and the mask covers the slots after the last grant
  a_program_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> cls_r == job_class(job_r));
  a_mask_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((after_r << 1) | after_r) == after_r && !after_r[0]);

  // A result is wide exactly when a high op emits it, and a high op follows
  // the low op of its word
  a_wide_is_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x_valid_r && x_op_r.emit |-> (x_op_r.fmt == FMT_WIDE) == x_op_r.hi);
  logic sva_low_prev_r;

  always_ff @(posedge i_clk) begin
    sva_low_prev_r <= x_valid_r && !x_op_r.hi;
  end

  a_high_after_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x_valid_r && x_op_r.hi |-> sva_low_prev_r);

  // Every program issues a result before it ends
  a_last_emits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x_valid_r && x_op_r.last |-> x_op_r.emit);

  // Sources hold the operand bits that a job reads after its grant clock.
  // Checked at the clock edge in the clocks of a running job only: as a
  // concurrent assertion the masked operands of every source were formed in
  // every clock, which took a quarter of the simulator's time in the line tests.
  always @(posedge i_clk) begin
    if (i_rst_n && active_r) begin
      a_opnd_held :
      assert ((i_opnd[job_r] & held_mask(job_r)) == sva_opnd_r);
    end
  end

  // Keep the orientation that a port job had at the grant
  logic [HOLD_W-1:0] sva_fwd_r;
  logic              sva_rev_r;
  logic [  LO_W-1:0] sva_port_time_r;
  logic [  LO_W-1:0] sva_span;
  ts_t               sva_loop;
  logic              sva_port_res;

  always_ff @(posedge i_clk) begin
    if (grant) begin
      sva_fwd_r <= opnd.c[HOLD_W-1:0];
      sva_rev_r <= opnd.rev;
    end
    if (sva_port_res && o_res.sel == SEL_PORT_TIME) begin
      sva_port_time_r <= o_res.value[LO_W-1:0];
    end
  end

  assign sva_port_res = o_res.valid && o_res.job inside {JOB_PORT1, JOB_PORT2, JOB_PORT3};
  assign sva_span = sva_rev_r ? sva_opnd_r.b[LO_W-1:0] - sva_port_time_r
      : sva_port_time_r - sva_opnd_r.b[LO_W-1:0];
  assign sva_loop = TS_W'(sva_span) - TS_W'(sva_fwd_r);

  // Only a port job's loop difference runs reversed
  a_reverse_ops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rev_no_carry || rev_invert |-> active_r && cls_r == CLS_PORT && mode_r);

  // Sources keep one job each and hold the request until the grant
  a_src_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req & sva_busy_r) == '0);

  // Per-source checks over all sources at once. A held request is kept as a
  // register of its antecedent, cleared in reset, in place of |=>, which also
  // avoids the simulator's false failure of disable iff around a reset in
  // mid-traffic.
  logic [NUM_JOBS-1:0] sva_wait_r;
  logic [NUM_JOBS-1:0] sva_over_last;
  logic [NUM_JOBS-1:0] sva_over_spaced;

  always_ff @(posedge i_clk) begin
    sva_wait_r <= i_rst_n ? (i_req & ~o_gnt) : '0;
  end

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      sva_over_last[j]   = sva_age_r[j] >= 6'(LAST_BOUND);
      sva_over_spaced[j] = sva_age_r[j] >= 6'(SPACED_BOUND);
    end
  end

  a_src_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sva_wait_r & ~i_req) == '0);

  // Last result within the bound, counting the request clock as the first
  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_over_last == '0);

  // Two clocks less while the frame job and the time difference keep their spacing
  a_budget_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sva_unspaced_r == '0 && !sva_close_pair |-> sva_over_spaced == '0);

  // Check the results against their model at the clock edge, before the
  // registers and the sources update, so every signal holds the value that a
  // concurrent assertion samples. The reset gate is the reset that the
  // registers see in that clock.
  always @(posedge i_clk) begin
    // After a reset the order starts at JOB_FRAME, a request in the first clock
    // after it is granted in that clock, and no result is on the bus
    if (i_rst_n && !sva_run_q)
      a_reset_first_clock : assert (o_gnt == sva_first_pick && !o_res.valid);

    if (i_rst_n) begin
      // The first op formed from the source is the one the table gives
      if (grant)
        a_first_op :
        assert (dec_op.x_sel == X_OPND && !dec_op.hi && dec_op.sub == sub_first &&
                y_first == sva_y_first);

      // A loop difference is taken in the orientation that its port job had at the grant
      if (sva_port_res && o_res.sel == SEL_PORT_LOOP)
        a_loop_orientation : assert (o_res.value == sva_loop);
    end
  end
  // verilator coverage_on
`endif

endmodule
