// Time base proof harness

module fv_timebase
  import odc_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input reg_req_t                 i_reg_req,
    input logic signed [TRIM_W-1:0] i_trim,
    input logic signed [TRIM_W-1:0] i_ptp_trim,
    input logic        [  NS_W-1:0] i_offset
);

  localparam int TIME_W = NS_W + FRAC_W;

  // Request as the reference decodes it
  typedef struct packed {
    logic            load;
    logic            step;
    logic            offset;
    logic            ptp_load;
    logic            ptp_step;
    logic [NS_W-1:0] host_value;
    logic [NS_W-1:0] offset_value;
  } request_t;

  reg_rsp_t              reg_rsp;
  systime_t              time_out;
  logic                  step_out;
  time_stage_t           ptp_stage;
  systime_t              ptp_time_out;
  logic                  ptp_step_out;
  logic     [TRIM_W-1:0] ptp_trim_out;

  logic                  init_r = 1'b1;
  request_t              request;
  request_t              staged_r;
  request_t              landing_r;
  logic     [TRIM_W-1:0] trim_r;
  logic     [TIME_W-1:0] ref_time_r;
  logic     [TIME_W-1:0] ref_time_nxt;
  logic     [TIME_W-1:0] ref_increment;
  logic     [TIME_W-1:0] ref_host_time;
  logic                  ref_step_r;
  logic     [TRIM_W-1:0] ptp_trim_r;
  logic     [TIME_W-1:0] ref_ptp_time_r;
  logic     [TIME_W-1:0] ref_ptp_time_nxt;
  logic     [TIME_W-1:0] ref_ptp_increment;
  logic                  ref_ptp_step_r;
  logic     [  NS_W-1:0] bytes_written;
  logic     [  NS_W-1:0] offset_new;

  odc_timebase u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_reg_req  (i_reg_req),
      .o_reg_rsp  (reg_rsp),
      .i_trim     (i_trim),
      .i_offset   (i_offset),
      .o_time     (time_out),
      .o_step     (step_out),
      .o_ptp_stage(ptp_stage)
  );

  // PTP counter on the shared stage
  odc_time_counter u_ptp_counter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_stage(ptp_stage),
      .i_trim (i_ptp_trim),
      .o_time (ptp_time_out),
      .o_step (ptp_step_out),
      .o_trim (ptp_trim_out)
  );

  // Staged addend of a request: host part, offset part and 1 ns unless a load
  function automatic logic [NS_W-1:0] addend_of(input request_t r);
    logic [NS_W-1:0] sum;
    sum = (r.load || r.step || r.ptp_load || r.ptp_step) ? r.host_value : '0;
    if (r.offset) sum = sum + r.offset_value;
    if (!r.load && !r.ptp_load) sum = sum + 64'd1;
    return sum;
  endfunction

  function automatic logic lands(input request_t r);
    return r.load || (r.step && (r.host_value != 0)) || (r.offset && (r.offset_value != 0));
  endfunction

  function automatic logic ptp_lands(input request_t r);
    return r.ptp_load || (r.ptp_step && (r.host_value != 0));
  endfunction

  function automatic logic any_request(input request_t r);
    return r.load || r.step || r.offset || r.ptp_load || r.ptp_step;
  endfunction

  // Start in reset, keep the trim within the clamp
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume ((i_trim <= TRIM_CLAMP_MAX) && (i_trim >= -TRIM_CLAMP_MAX));
    assume ((i_ptp_trim <= TRIM_CLAMP_MAX) && (i_ptp_trim >= -TRIM_CLAMP_MAX));
  end

  // Take writes as the register path delivers them, unwritten bytes zero
  always_comb begin
    for (int i = 0; i < NS_W / 8; i++) begin
      if (i_reg_req.wr && !i_reg_req.wstrb[i]) assume (i_reg_req.wdata[8*i+:8] == 8'h00);
    end
  end

  // Decode requests
  always_comb begin
    for (int i = 0; i < NS_W / 8; i++) begin
      bytes_written[8*i+:8] = i_reg_req.wstrb[i] ? i_reg_req.wdata[8*i+:8] : 8'h00;
      offset_new[8*i+:8] = i_reg_req.wstrb[i] ? i_reg_req.wdata[8*i+:8] : i_offset[8*i+:8];
    end
    request.load = i_reg_req.wr && (i_reg_req.wstrb[7:4] != 4'h0)
        && ({i_reg_req.addr[11:3], 3'b000} == REG_LOAD_LO);
    request.step = i_reg_req.wr && (i_reg_req.wstrb[7:4] != 4'h0)
        && ({i_reg_req.addr[11:3], 3'b000} == REG_STEP_LO);
    request.offset = i_reg_req.wr && ({i_reg_req.addr[11:3], 3'b000} == REG_OFFSET_LO);
    request.ptp_load = i_reg_req.wr && !i_reg_req.dg && (i_reg_req.wstrb[7:4] != 4'h0)
        && ({i_reg_req.addr[11:3], 3'b000} == REG_PTP_LOAD_LO);
    request.ptp_step = i_reg_req.wr && !i_reg_req.dg && (i_reg_req.wstrb[7:4] != 4'h0)
        && ({i_reg_req.addr[11:3], 3'b000} == REG_PTP_STEP_LO);
    request.host_value = bytes_written;
    request.offset_value = offset_new - i_offset;
  end

  // Reference counter: land two clocks after staging, host first
  always_comb begin
    ref_increment = {64'd1, NOMINAL_FRAC + trim_r};
    if (landing_r.load) begin
      ref_host_time = {landing_r.host_value, 32'h0};
    end else if (landing_r.step) begin
      ref_host_time = ref_time_r + ref_increment + {landing_r.host_value, 32'h0};
    end else begin
      ref_host_time = ref_time_r + ref_increment;
    end
    if (landing_r.offset) begin
      ref_time_nxt = ref_host_time + {landing_r.offset_value, 32'h0};
    end else begin
      ref_time_nxt = ref_host_time;
    end
  end

  // Reference PTP counter: PTP loads and steps only, on its own trim
  always_comb begin
    ref_ptp_increment = {64'd1, NOMINAL_FRAC + ptp_trim_r};
    if (landing_r.ptp_load) begin
      ref_ptp_time_nxt = {landing_r.host_value, 32'h0};
    end else if (landing_r.ptp_step) begin
      ref_ptp_time_nxt = ref_ptp_time_r + ref_ptp_increment + {landing_r.host_value, 32'h0};
    end else begin
      ref_ptp_time_nxt = ref_ptp_time_r + ref_ptp_increment;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r       <= '0;
      landing_r      <= '0;
      trim_r         <= '0;
      ref_time_r     <= '0;
      ref_step_r     <= 1'b0;
      ptp_trim_r     <= '0;
      ref_ptp_time_r <= '0;
      ref_ptp_step_r <= 1'b0;
    end else begin
      staged_r       <= request;
      landing_r      <= staged_r;
      trim_r         <= i_trim;
      ref_time_r     <= ref_time_nxt;
      ref_step_r     <= lands(landing_r);
      ptp_trim_r     <= i_ptp_trim;
      ref_ptp_time_r <= ref_ptp_time_nxt;
      ref_ptp_step_r <= ptp_lands(landing_r);
    end
  end

  // Properties
  always_comb begin
    if (!init_r) begin
      assert (time_out == ref_time_r);
      assert (step_out == ref_step_r);
      assert (ptp_time_out == ref_ptp_time_r);
      assert (ptp_step_out == ref_ptp_step_r);
      assert (ptp_trim_out == ptp_trim_r);
    end
  end

  // Relate the pipeline to the reference, so that induction closes
  always_comb begin
    if (!init_r) begin
      assert (u_dut.u_counter.ns_hi_inc_r == u_dut.u_counter.ns_hi_r + 32'd1);
      assert (u_dut.u_counter.inc_frac_r == NOMINAL_FRAC + trim_r);
      assert (u_dut.stage_request_r == any_request(staged_r));
      assert (u_dut.sys_stage.land == lands(staged_r));
      assert (ptp_stage.land == ptp_lands(staged_r));
      assert (u_dut.stage_load_r == (staged_r.load || staged_r.ptp_load));
      if (u_dut.stage_request_r) begin
        assert (u_dut.stage_ptp_r == (staged_r.ptp_load || staged_r.ptp_step));
        assert ({u_dut.stage_addend_r[63:32] + {30'b0, u_dut.stage_carry_r},
                 u_dut.stage_addend_r[31:0]} == addend_of(staged_r));
      end
      assert (u_dut.u_counter.land_r == lands(landing_r));
      assert (u_dut.u_counter.land_load_r == (u_dut.u_counter.land_r && landing_r.load));
      if (!u_dut.u_counter.land_r) assert (u_dut.u_counter.addend_lo_r == 32'd1);
      if (u_dut.u_counter.land_r) begin
        assert (u_dut.u_counter.addend_lo_r == addend_of(landing_r) [31:0]);
        if (landing_r.load) begin
          assert (u_dut.u_counter.land_hi_r == addend_of(landing_r) [63:32]);
        end else begin
          assert (u_dut.u_counter.land_hi_r == u_dut.u_counter.ns_hi_r + addend_of(landing_r) [63:32]);
        end
      end
      assert (u_ptp_counter.ns_hi_inc_r == u_ptp_counter.ns_hi_r + 32'd1);
      assert (u_ptp_counter.inc_frac_r == NOMINAL_FRAC + ptp_trim_r);
      assert (u_ptp_counter.land_r == ptp_lands(landing_r));
      assert (u_ptp_counter.land_load_r == (u_ptp_counter.land_r && landing_r.ptp_load));
      if (!u_ptp_counter.land_r) assert (u_ptp_counter.addend_lo_r == 32'd1);
      if (u_ptp_counter.land_r) begin
        assert (u_ptp_counter.addend_lo_r == addend_of(landing_r) [31:0]);
        if (landing_r.ptp_load) begin
          assert (u_ptp_counter.land_hi_r == addend_of(landing_r) [63:32]);
        end else begin
          assert (u_ptp_counter.land_hi_r == u_ptp_counter.ns_hi_r + addend_of(landing_r) [63:32]);
        end
      end
    end
  end

  // Read answers
  always_comb begin
    if (init_r) begin
      // registers not yet reset
    end else if (i_reg_req.addr[11:3] == REG_TRIM[11:3]) begin
      assert ((reg_rsp.hit == !i_reg_req.addr[2]) && (reg_rsp.rdata == {32'h0, trim_r}));
    end else if ((i_reg_req.addr[11:3] == REG_LOAD_LO[11:3])
        || (i_reg_req.addr[11:3] == REG_STEP_LO[11:3])) begin
      assert (reg_rsp.hit && (reg_rsp.rdata == 64'h0));
    end else begin
      assert (!reg_rsp.hit && (reg_rsp.rdata == 64'h0));
    end
  end

  // Reach landings around a wrap of the low word
  always_comb begin
    if (!init_r) begin
      cover (u_dut.u_counter.land_r && !u_dut.u_counter.land_load_r && u_dut.u_counter.lo_carry);
      cover (u_dut.sys_stage.land && !u_dut.stage_load_r && u_dut.u_counter.lo_carry);
      cover (step_out && u_dut.u_counter.lo_carry);
      cover (u_dut.u_counter.land_r && u_dut.u_counter.land_load_r && (u_dut.u_counter.addend_lo_r == 32'hFFFF_FFFF));
      cover (u_dut.u_counter.land_r && (u_dut.u_counter.addend_lo_r == 32'h0000_0000) && !u_dut.u_counter.land_load_r);
      cover (u_ptp_counter.land_r && !u_ptp_counter.land_load_r && u_ptp_counter.lo_carry);
    end
  end

endmodule
