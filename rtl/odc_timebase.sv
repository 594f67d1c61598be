// Otley-DC time base

module odc_timebase
  import odc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  reg_req_t                 i_reg_req,
    output reg_rsp_t                 o_reg_rsp,
    input  logic signed [TRIM_W-1:0] i_trim,
    input  logic        [  NS_W-1:0] i_offset,
    output systime_t                 o_time,
    output logic                     o_step
);

  localparam int WORD_W = 32;
  localparam int BYTE_W = 8;
  localparam int TIME_BYTES = NS_W / BYTE_W;
  localparam int CARRY_W = 2;
  localparam int SUM_W = WORD_W + CARRY_W;
  localparam logic [WORD_W-1:0] ONE_NS = 1;

  // Register groups of 8 bytes and the address bits that tell them apart
  localparam int GROUP_W = 9;
  localparam logic [GROUP_W-1:0] GRP_LOAD = REG_LOAD_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_STEP = REG_STEP_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_OFFSET = REG_OFFSET_LO[11:3];
  localparam logic [GROUP_W-1:0] GRP_TRIM = REG_TRIM[11:3];
  localparam int OFFSET_BIT = 5;
  localparam int STEP_BIT = 3;

  // Register decode
  logic                         load_group;
  logic                         step_group;
  logic                         offset_group;
  logic                         trim_word;
  logic                         host_commit;
  logic                         host_load;
  logic                         host_step;
  logic                         offset_write;
  logic        [      NS_W-1:0] write_value;
  logic        [TIME_BYTES-1:0] offset_strobe;
  logic        [      NS_W-1:0] offset_old;
  logic        [      NS_W-1:0] subtrahend;
  logic                         load_pick;

  // Staged addend
  logic        [    WORD_W-1:0] addend_lo;
  logic        [   CARRY_W-1:0] addend_lo_carry;
  logic        [    WORD_W-1:0] addend_hi;
  logic                         request;
  logic                         stage_request_r;
  logic                         stage_zero;
  logic                         stage_valid;
  logic                         stage_load_r;
  logic        [      NS_W-1:0] stage_addend_r;
  logic        [   CARRY_W-1:0] stage_carry_r;

  // Landing candidates
  logic        [    WORD_W-1:0] cand_base;
  logic        [    WORD_W-1:0] cand_sum;
  logic        [    WORD_W-1:0] cand_sum_inc;
  logic        [   CARRY_W-1:0] cand_carry_inc;
  logic                         cand_carry;
  logic                         land_r;
  logic                         land_load_r;
  logic        [    WORD_W-1:0] land_hi_nxt;
  logic        [    WORD_W-1:0] land_hi_r;
  logic        [    WORD_W-1:0] addend_lo_nxt;
  logic        [    WORD_W-1:0] addend_lo_r;

  // Time registers
  logic        [    FRAC_W-1:0] frac_r;
  logic        [    WORD_W-1:0] ns_lo_r;
  logic        [    WORD_W-1:0] ns_hi_r;
  logic        [    WORD_W-1:0] ns_hi_inc_r;
  logic        [    FRAC_W-1:0] inc_frac_r;
  logic signed [    TRIM_W-1:0] applied_trim;

  // Tick datapath
  logic                         frac_carry;
  logic        [    FRAC_W-1:0] frac_sum;
  logic                         lo_carry_base;
  logic        [    WORD_W-1:0] lo_sum_base;
  logic                         lo_carry_inc;
  logic        [    WORD_W-1:0] lo_sum_inc;
  logic                         lo_carry;
  logic        [    WORD_W-1:0] hi_base;
  logic        [    WORD_W-1:0] hi_base_inc;
  logic        [    WORD_W-1:0] hi_base_inc2;
  logic        [    FRAC_W-1:0] frac_nxt;
  logic        [    WORD_W-1:0] ns_lo_nxt;
  logic        [    WORD_W-1:0] ns_hi_nxt;
  logic        [    WORD_W-1:0] ns_hi_inc_nxt;
  logic                         step_r;

  // Decode register groups
  assign load_group = (i_reg_req.addr[11:3] == GRP_LOAD);
  assign step_group = (i_reg_req.addr[11:3] == GRP_STEP);
  assign offset_group = (i_reg_req.addr[11:3] == GRP_OFFSET);
  assign trim_word = (i_reg_req.addr == REG_TRIM[11:2]);

  // Answer register reads
  assign o_reg_rsp.hit = load_group | step_group | trim_word;
  assign o_reg_rsp.rdata = (i_reg_req.addr[11:3] == GRP_TRIM) ? {{WORD_W{1'b0}}, applied_trim} : '0;

  // Commit on a write that carries the high word
  // The register path delivers unwritten bytes as zero, so the write data is
  // taken as it comes and no strobe sits in front of the addend adders.
  assign host_commit = i_reg_req.wr & (|i_reg_req.wstrb[TIME_BYTES-1:TIME_BYTES/2]);
  assign host_load = host_commit & load_group;
  assign host_step = host_commit & step_group;
  assign write_value = i_reg_req.wdata;

  // Every OFFSET write steps by the written bytes minus the bytes they replace
  assign offset_write = i_reg_req.wr & offset_group;

  assign request = host_load | host_step | offset_write;

  // Form addend S = value - subtrahend + 1 ns, which is value + ~subtrahend + 2
  // The path carries one access per clock, so the three requests never meet
  // here and share one sum. The subtrahend is the replaced OFFSET bytes and 0
  // for STEP. A LOAD stages the written value past the adder, so that its
  // address bits select after the carry chain and not in front of it. Single
  // address bits tell the groups apart, which keeps the full decode out of the
  // carry chain. The low word can carry 2 into the upper word.
  assign offset_strobe = i_reg_req.wstrb
      & {TIME_BYTES{i_reg_req.addr[OFFSET_BIT] == REG_OFFSET_LO[OFFSET_BIT]}};
  always_comb begin
    for (int b = 0; b < TIME_BYTES; b++) begin
      offset_old[BYTE_W*b+:BYTE_W] = offset_strobe[b] ? i_offset[BYTE_W*b+:BYTE_W] : '0;
    end
  end

  assign subtrahend = offset_old;
  assign {addend_lo_carry, addend_lo} = {{CARRY_W{1'b0}}, write_value[WORD_W-1:0]}
      + {{CARRY_W{1'b0}}, ~subtrahend[WORD_W-1:0]} + SUM_W'(2);
  assign addend_hi = write_value[NS_W-1:WORD_W] + ~subtrahend[NS_W-1:WORD_W];
  assign load_pick = i_reg_req.addr[OFFSET_BIT] != REG_OFFSET_LO[OFFSET_BIT]
      && i_reg_req.addr[STEP_BIT] != REG_STEP_LO[STEP_BIT];

  // Stage the addend
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_request_r <= 1'b0;
      stage_load_r    <= 1'b0;
    end else begin
      stage_request_r <= request;
      stage_load_r    <= host_load;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_addend_r <= load_pick ? write_value : {addend_hi, addend_lo};
    stage_carry_r  <= load_pick ? '0 : addend_lo_carry;
  end

  // Drop steps of zero, which leave S at 1 ns, while a load always lands
  always_comb begin
    case (stage_carry_r)
      CARRY_W'(0): stage_zero = stage_addend_r[NS_W-1:WORD_W] == '0;
      CARRY_W'(1): stage_zero = stage_addend_r[NS_W-1:WORD_W] == '1;
      default: stage_zero = stage_addend_r[NS_W-1:WORD_W] == ~ONE_NS;
    endcase
    stage_zero = stage_zero && stage_addend_r[WORD_W-1:0] == ONE_NS;
  end

  assign stage_valid = stage_request_r & (stage_load_r | ~stage_zero);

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
  assign cand_base = stage_load_r ? '0 : hi_base;
  assign cand_carry_inc = stage_carry_r + CARRY_W'(1);
  assign cand_sum = cand_base + stage_addend_r[NS_W-1:WORD_W] + WORD_W'(stage_carry_r);
  assign cand_sum_inc = cand_base + stage_addend_r[NS_W-1:WORD_W] + WORD_W'(cand_carry_inc);
  assign cand_carry = lo_carry & ~stage_load_r;

  assign land_hi_nxt = cand_carry ? cand_sum_inc : cand_sum;
  assign addend_lo_nxt = stage_valid ? stage_addend_r[WORD_W-1:0] : ONE_NS;

  // Land the staged request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r      <= 1'b0;
      land_load_r <= 1'b0;
      addend_lo_r <= ONE_NS;
      step_r      <= 1'b0;
    end else begin
      land_r      <= stage_valid;
      land_load_r <= stage_valid & stage_load_r;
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

  // Reads have no side effect and every writer is treated alike
  logic unused_inputs;

  assign unused_inputs = ^{i_reg_req.rd, i_reg_req.dg};

  assign o_time.ns = {ns_hi_r, ns_lo_r};
  assign o_time.frac = frac_r;
  assign o_step = step_r;

`ifndef SYNTHESIS
  // verilator coverage_off
  // The subtrahend picks its group by two address bits alone
  initial begin
    assert (REG_OFFSET_LO[OFFSET_BIT] != REG_LOAD_LO[OFFSET_BIT]
            && REG_LOAD_LO[OFFSET_BIT] == REG_STEP_LO[OFFSET_BIT]
            && REG_LOAD_LO[11:STEP_BIT+1] == REG_STEP_LO[11:STEP_BIT+1]
            && REG_LOAD_LO[STEP_BIT] != REG_STEP_LO[STEP_BIT]);
  end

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
    sva_request_r <= {sva_request_r[0], stage_valid};
    sva_landing_r <= i_rst_n ? {sva_landing_r[0], stage_valid} : '0;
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
