// Otley-DC time counter

module odc_time_counter
  import odc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  time_stage_t              i_stage,
    input  logic signed [TRIM_W-1:0] i_trim,
    output systime_t                 o_time,
    output logic                     o_step,
    output logic signed [TRIM_W-1:0] o_trim
);

  localparam int WORD_W = 32;
  localparam logic [WORD_W-1:0] ONE_NS = 1;

  // Landing candidates
  logic        [       WORD_W-1:0] cand_base;
  logic        [       WORD_W-1:0] cand_sum;
  logic        [       WORD_W-1:0] cand_sum_inc;
  logic        [STAGE_CARRY_W-1:0] cand_carry_inc;
  logic                            cand_carry;
  logic                            land_r;
  logic                            land_load_r;
  logic        [       WORD_W-1:0] land_hi_nxt;
  logic        [       WORD_W-1:0] land_hi_r;
  logic        [       WORD_W-1:0] addend_lo_nxt;
  logic        [       WORD_W-1:0] addend_lo_r;

  // Time registers
  logic        [       FRAC_W-1:0] frac_r;
  logic        [       WORD_W-1:0] ns_lo_r;
  logic        [       WORD_W-1:0] ns_hi_r;
  logic        [       WORD_W-1:0] ns_hi_inc_r;
  logic        [       FRAC_W-1:0] inc_frac_r;
  logic signed [       TRIM_W-1:0] applied_trim;

  // Tick datapath
  logic                            frac_carry;
  logic        [       FRAC_W-1:0] frac_sum;
  logic                            lo_carry_base;
  logic        [       WORD_W-1:0] lo_sum_base;
  logic                            lo_carry_inc;
  logic        [       WORD_W-1:0] lo_sum_inc;
  logic                            lo_carry;
  logic        [       WORD_W-1:0] hi_base;
  logic        [       WORD_W-1:0] hi_base_inc;
  logic        [       WORD_W-1:0] hi_base_inc2;
  logic        [       FRAC_W-1:0] frac_nxt;
  logic        [       WORD_W-1:0] ns_lo_nxt;
  logic        [       WORD_W-1:0] ns_hi_nxt;
  logic        [       WORD_W-1:0] ns_hi_inc_nxt;
  logic                            step_r;

  // Pick the upper word candidates of this tick
  assign hi_base = land_r ? land_hi_r : ns_hi_r;
  assign hi_base_inc = land_r ? land_hi_r + ONE_NS : ns_hi_inc_r;
  assign hi_base_inc2 = land_r ? land_hi_r + WORD_W'(2) : ns_hi_inc_r + ONE_NS;

  // Fraction carry picks the nanosecond sum
  assign {frac_carry, frac_sum} = {1'b0, frac_r} + {1'b0, inc_frac_r};
  assign {lo_carry_base, lo_sum_base} = {1'b0, ns_lo_r} + {1'b0, addend_lo_r};
  assign {lo_carry_inc, lo_sum_inc} = {1'b0, ns_lo_r} + {1'b0, addend_lo_r} + (WORD_W + 1)'(1);
  assign lo_carry = ~land_load_r & (frac_carry ? lo_carry_inc : lo_carry_base);

  // Low word carry picks the upper word
  assign frac_nxt = land_load_r ? '0 : frac_sum;
  assign ns_lo_nxt = land_load_r ? addend_lo_r : (frac_carry ? lo_sum_inc : lo_sum_base);
  assign ns_hi_nxt = lo_carry ? hi_base_inc : hi_base;
  assign ns_hi_inc_nxt = lo_carry ? hi_base_inc2 : hi_base_inc;

  // Prepare the upper candidates from the word this tick leaves. The low
  // addend's carry enters here, a load starts from zero, and the carry of this
  // tick moves the candidate up by one.
  assign cand_base = i_stage.load ? '0 : hi_base;
  assign cand_carry_inc = i_stage.carry + STAGE_CARRY_W'(1);
  assign cand_sum = cand_base + i_stage.addend[NS_W-1:WORD_W] + WORD_W'(i_stage.carry);
  assign cand_sum_inc = cand_base + i_stage.addend[NS_W-1:WORD_W] + WORD_W'(cand_carry_inc);
  assign cand_carry = lo_carry & ~i_stage.load;

  assign land_hi_nxt = cand_carry ? cand_sum_inc : cand_sum;
  assign addend_lo_nxt = i_stage.land ? i_stage.addend[WORD_W-1:0] : ONE_NS;

  // Land the staged request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r      <= 1'b0;
      land_load_r <= 1'b0;
      addend_lo_r <= ONE_NS;
      step_r      <= 1'b0;
    end else begin
      land_r      <= i_stage.land;
      land_load_r <= i_stage.land & i_stage.load;
      addend_lo_r <= addend_lo_nxt;
      step_r      <= land_r;
    end
  end

  always_ff @(posedge i_clk) begin
    land_hi_r <= land_hi_nxt;
  end

  // Advance the time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r      <= '0;
      ns_lo_r     <= '0;
      ns_hi_r     <= '0;
      ns_hi_inc_r <= ONE_NS;
    end else begin
      frac_r      <= frac_nxt;
      ns_lo_r     <= ns_lo_nxt;
      ns_hi_r     <= ns_hi_nxt;
      ns_hi_inc_r <= ns_hi_inc_nxt;
    end
  end

  // Register the trimmed increment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_frac_r <= NOMINAL_FRAC;
    end else begin
      inc_frac_r <= NOMINAL_FRAC + $unsigned(i_trim);
    end
  end

  assign applied_trim = $signed(inc_frac_r - NOMINAL_FRAC);

  assign o_time.ns = {ns_hi_r, ns_lo_r};
  assign o_time.frac = frac_r;
  assign o_step = step_r;
  assign o_trim = applied_trim;

`ifndef SYNTHESIS
  // verilator coverage_off
  logic [NS_W+FRAC_W-1:0] time_now;
  logic [NS_W+FRAC_W-1:0] time_expected_r;
  logic                   running_r;

  // Expect one increment per clock
  assign time_now = {o_time.ns, o_time.frac};

  always_ff @(posedge i_clk) begin
    time_expected_r <= time_now + {{WORD_W{1'b0}}, ONE_NS, inc_frac_r};
    running_r       <= i_rst_n;
  end

  a_trim_in_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_trim <= TRIM_CLAMP_MAX) && (i_trim >= -TRIM_CLAMP_MAX));

  a_applied_trim_in_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (applied_trim <= TRIM_CLAMP_MAX) && (applied_trim >= -TRIM_CLAMP_MAX));

  // Delay the requests by two clocks in place of $past and ##2. The line that
  // opens attempts is cleared in reset, as disable iff ends them, and the copy
  // for $past is not.
  logic [1:0] sva_request_r;
  logic [1:0] sva_landing_r;

  always_ff @(posedge i_clk) begin
    sva_request_r <= {sva_request_r[0], i_stage.land};
    sva_landing_r <= i_rst_n ? {sva_landing_r[0], i_stage.land} : '0;
  end

  a_step_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step |-> sva_request_r[1]);

  a_request_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_landing_r[1] |-> o_step);

  a_steady_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r && !o_step |-> time_now == time_expected_r);

  a_upper_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ns_hi_inc_r == ns_hi_r + ONE_NS);

  a_addend_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !land_r |-> addend_lo_r == ONE_NS);
  // verilator coverage_on
`endif

endmodule
