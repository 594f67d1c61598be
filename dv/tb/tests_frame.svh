// Otley-DC frame and datagram tests

`include "odc_frame_env.svh"

// Inputs of one sampling edge on the frame side
typedef struct packed {
  logic [MAX_PORTS-1:0]      sof_valid;
  logic [MAX_PORTS-1:0][3:0] sof_phase;
  logic                      dg_valid;
  logic [11:0]               dg_addr;
  logic                      dg_read;
  logic                      dg_write;
  logic [7:0]                dg_wdata;
  logic                      dg_frame_end;
  logic                      dg_frame_ok;
} frame_stim_t;

// Frame-side environment state
odc_frame_model          fmodel;
odc_frame_timeline       ftime;
frame_stim_t             fstim                [longint unsigned];
logic              [7:0] fexp_rdata           [longint unsigned];
bit                      fexp_known           [longint unsigned];
logic             [11:0] fexp_ring_addr       [longint unsigned];
longint unsigned         fexp_ring_edge       [longint unsigned];
bit                      frame_env_on = 1'b0;
longint unsigned         frame_reset_edge;
longint unsigned         frame_reset_from = 0;
longint unsigned         frame_reset_to = 0;
int unsigned             frame_reads_checked;
int unsigned             frame_reads_skipped;
int unsigned             frame_bytes_sent;

// Speed bit and phase-code bit 4 of the starts of frame, by edge
typedef struct packed {
  logic [MAX_PORTS-1:0] gbe;
  logic [MAX_PORTS-1:0] code_high;
} frame_speed_stim_t;

frame_speed_stim_t       fspeed               [longint unsigned];

// Link levels from an edge on, the circulating mark of a frame end, and the
// reset seen at the last rising edge
logic [MAX_PORTS-1:0]    flink                [longint unsigned];
bit                      fcirc                [longint unsigned];
logic [MAX_PORTS-1:0]    frame_link_level = '1;
bit                      frame_link_reset;

// Add a start of frame to the schedule; bit 4 of a 100 Mb/s code is driven at random
function automatic void frame_put_sof(int port, longint unsigned at_edge, logic [4:0] code,
                                      bit gbe = 1'b0);
  frame_stim_t s;
  frame_speed_stim_t speed;
  s = fstim.exists(at_edge) ? fstim[at_edge] : '0;
  speed = fspeed.exists(at_edge) ? fspeed[at_edge] : '0;
  if (frame_env_on && at_edge <= tb_if.cycle)
    $error("frame schedule: start of frame at edge %0d, which has passed", at_edge);
  if (s.sof_valid[port]) $error("frame schedule: port %0d twice at edge %0d", port, at_edge);
  s.sof_valid[port] = 1'b1;
  s.sof_phase[port] = code[3:0];
  speed.gbe[port] = gbe;
  speed.code_high[port] = gbe ? code[4] : 1'($urandom);
  fstim[at_edge] = s;
  fspeed[at_edge] = speed;
endfunction

// Add a byte strobe or a frame end to the schedule
function automatic void frame_put_slot(longint unsigned at_edge, odc_slot_t slot);
  frame_stim_t s;
  s = fstim.exists(at_edge) ? fstim[at_edge] : '0;
  if (frame_env_on && at_edge <= tb_if.cycle)
    $error("frame schedule: byte slot at edge %0d, which has passed", at_edge);
  if ((slot.frame_end && s.dg_frame_end) || (!slot.frame_end && s.dg_valid))
    $error("frame schedule: two slots of one kind at edge %0d", at_edge);
  if (slot.frame_end) begin
    s.dg_frame_end = 1'b1;
    s.dg_frame_ok  = slot.ok;
  end else begin
    s.dg_valid = 1'b1;
    s.dg_addr  = slot.addr;
    s.dg_read  = slot.rd;
    s.dg_write = slot.wr;
    s.dg_wdata = slot.wdata;
  end
  fstim[at_edge] = s;
endfunction

// Set the link levels from an edge on
function automatic void frame_put_link(longint unsigned at_edge, logic [MAX_PORTS-1:0] level);
  if (frame_env_on && at_edge <= tb_if.cycle)
    $error("frame schedule: link level at edge %0d, which has passed", at_edge);
  flink[at_edge] = level;
endfunction

// Give a scheduled frame end its circulating mark
function automatic void frame_put_circ(longint unsigned at_edge, bit mark);
  fcirc[at_edge] = mark;
endfunction

// Drive the frame-side inputs for the next edge; the circulating mark is
// random away from a frame end
function automatic void frame_drive(longint unsigned next_edge);
  frame_stim_t s;
  frame_speed_stim_t speed;
  if (flink.exists(next_edge)) begin
    frame_link_level = flink[next_edge];
    flink.delete(next_edge);
  end
  tb_if.link = frame_link_level;
  s = fstim.exists(next_edge) ? fstim[next_edge] : '0;
  tb_if.dg_frame_circ = !s.dg_frame_end ? 1'($urandom) :
      (fcirc.exists(next_edge) ? fcirc[next_edge] : 1'b0);
  speed = fspeed.exists(next_edge) ? fspeed[next_edge] : '0;
  tb_if.sof_valid = s.sof_valid;
  for (int port = 0; port < MAX_PORTS; port++) begin
    tb_if.sof_phase[port] = s.sof_valid == '0 ? 5'($urandom) :
        {speed.code_high[port], s.sof_phase[port]};
    tb_if.sof_gbe[port] = s.sof_valid[port] ? speed.gbe[port] : 1'($urandom);
  end
  tb_if.dg_valid = s.dg_valid;
  tb_if.dg_addr = s.dg_valid ? s.dg_addr : 12'($urandom);
  tb_if.dg_read = s.dg_valid ? s.dg_read : 1'($urandom);
  tb_if.dg_write = s.dg_valid ? s.dg_write : 1'($urandom);
  tb_if.dg_wdata = s.dg_valid ? s.dg_wdata : 8'($urandom);
  tb_if.dg_frame_end = s.dg_frame_end;
  tb_if.dg_frame_ok = s.dg_frame_end ? s.dg_frame_ok : 1'($urandom);
endfunction

// Feed the model with the inputs sampled at an edge
function automatic void frame_sample(longint unsigned at_edge);
  frame_stim_t s;
  frame_speed_stim_t speed;
  ts_t raw;
  if (!fstim.exists(at_edge)) begin
    fmodel.advance(at_edge);
    return;
  end
  s = fstim[at_edge];
  speed = fspeed.exists(at_edge) ? fspeed[at_edge] : '0;
  fspeed.delete(at_edge);
  if (at_edge >= frame_reset_from && at_edge <= frame_reset_to) begin
    // Inputs sampled in reset are ignored by the block
    fstim.delete(at_edge);
    fcirc.delete(at_edge);
    return;
  end
  raw = ftime.raw(at_edge);
  if (s.sof_valid != '0 && !ftime.known(at_edge)) begin
    $error("frame schedule: start of frame at edge %0d while the time is not known", at_edge);
  end
  // A byte in the clock of a frame end belongs to the closing frame, and one
  // in the clock of a port-0 start of frame to the frame that it opens
  if (s.dg_frame_end && !s.sof_valid[0]) begin
    if (s.dg_valid) frame_sample_byte(at_edge, s);
    fmodel.frame_end(at_edge, s.dg_frame_ok, fcirc.exists(at_edge) ? fcirc[at_edge] : 1'b0);
  end
  fcirc.delete(at_edge);
  if (s.sof_valid[0]) fmodel.sof0(at_edge, raw, {speed.code_high[0], s.sof_phase[0]}, speed.gbe[0]);
  for (int k = 1; k < MAX_PORTS; k++) begin
    if (s.sof_valid[k])
      fmodel.sofk(at_edge, k, raw, {speed.code_high[k], s.sof_phase[k]}, speed.gbe[k]);
  end
  if (s.dg_valid && !(s.dg_frame_end && !s.sof_valid[0])) frame_sample_byte(at_edge, s);
  fmodel.advance(at_edge);
  frame_take_steps();
  fstim.delete(at_edge);
endfunction

// Feed one byte strobe to the model and note the read byte it expects
function automatic void frame_sample_byte(longint unsigned at_edge, frame_stim_t s);
  logic [7:0] expected;
  bit predicted;
  frame_bytes_sent++;
  fmodel.time_on_path_known = ftime.known(at_edge + 2);
  fmodel.time_on_path = ftime.at(at_edge + 2);
  expected = fmodel.byte_strobe(at_edge, s.dg_addr, s.dg_read, s.dg_write, s.dg_wdata, predicted);
  if (s.dg_read) begin
    fexp_rdata[at_edge+DG_RD_LATENCY] = expected;
    fexp_known[at_edge+DG_RD_LATENCY] = predicted;
    if (fmodel.last_read_edge != 0 && odc_frame_model::ring_lazy(s.dg_addr)) begin
      fexp_ring_addr[at_edge+DG_RD_LATENCY] = s.dg_addr;
      fexp_ring_edge[at_edge+DG_RD_LATENCY] = fmodel.last_read_edge;
    end
  end
endfunction

// Move the offset steps the model requested onto the time line
function automatic void frame_take_steps();
  while (fmodel.step_request.size() != 0) begin
    logic [63:0] delta;
    longint unsigned strobe_edge;
    delta = fmodel.step_request.pop_front();
    strobe_edge = fmodel.step_request_edge.pop_front();
    ftime.step(strobe_edge, strobe_edge, delta);
    fmodel.step(strobe_edge, strobe_edge);
  end
endfunction

// Compare the read data seen at an edge with the model
function automatic void frame_observe(longint unsigned at_edge);
  // A read taken before or during reset returns nothing once reset is sampled
  bit in_reset;
  in_reset = at_edge > frame_reset_from && at_edge - DG_RD_LATENCY <= frame_reset_to;
  if (in_reset && fexp_rdata.exists(at_edge)) begin
    fexp_rdata.delete(at_edge);
    fexp_known.delete(at_edge);
  end

  // A byte of a frame that can take more than one DELAY agrees with one of them
  if (fexp_rdata.exists(at_edge) && fexp_known[at_edge])
    fexp_rdata[at_edge] = fmodel.observe_byte(at_edge - DG_RD_LATENCY, tb_if.dg_rdata,
                                              fexp_rdata[at_edge]);
  if (fexp_ring_edge.exists(at_edge)) begin
    if (fexp_rdata.exists(at_edge)) begin
      fexp_rdata[at_edge] = fmodel.ring_byte(fexp_ring_addr[at_edge], fexp_ring_edge[at_edge]);
      fexp_known[at_edge] = 1'b1;
    end
    fexp_ring_addr.delete(at_edge);
    fexp_ring_edge.delete(at_edge);
  end
  if (fexp_rdata.exists(at_edge)) begin
    logic [7:0] expected;
    expected = fexp_rdata[at_edge];
    chk.check(tb_if.dg_rvalid === 1'b1, $sformatf("read data valid at edge %0d", at_edge));
    if (!fexp_known[at_edge]) begin
      frame_reads_skipped++;
    end else begin
      frame_reads_checked++;
      chk.check(
          tb_if.dg_rdata === expected, $sformatf(
          "read byte at edge %0d: seen 0x%02h, expected 0x%02h", at_edge, tb_if.dg_rdata, expected
          ));
    end
    fexp_rdata.delete(at_edge);
    fexp_known.delete(at_edge);
  end else begin
    chk.check(tb_if.dg_rvalid === 1'b0, $sformatf("no read data at edge %0d", at_edge));
  end
endfunction

// Run the frame side every clock: check, feed the model, drive
always @(negedge clk) begin
  if (frame_env_on) begin
    frame_observe(tb_if.cycle + 1);
    frame_sample(tb_if.cycle);
    frame_drive(tb_if.cycle + 1);
  end
end

// At each rising edge, give the ring model the link levels of the clock that
// ends there, and the host writes of RING, LINK and IRQ_LINK that completed
// there. Such a write was on the register path in the clock before, so the
// model has it before it samples the next start of frame.
always @(posedge clk) begin
  if (frame_env_on && fmodel != null) begin
    if (tb_if.rst_n !== 1'b1) begin
      frame_link_reset = 1'b1;
    end else begin
      if (frame_link_reset) fmodel.ring.link_seen = 1'b0;
      frame_link_reset = 1'b0;
      fmodel.ring.link_sample(tb_if.cycle + 1, tb_if.link);
      if (tb_if.psel === 1'b1 && tb_if.penable === 1'b1 && tb_if.pready === 1'b1 &&
          tb_if.pwrite === 1'b1)
        frame_ring_write(tb_if.cycle, tb_if.paddr, tb_if.pwdata, tb_if.pstrb);
    end
  end
end

// Host write of a ring register on the path in clock w
function automatic void frame_ring_write(longint unsigned w, logic [11:0] addr, logic [31:0] data,
                                        logic [3:0] strb);
  logic [31:0] written;
  for (int b = 0; b < 4; b++) written[8*b+:8] = strb[b] ? data[8*b+:8] : 8'h00;
  case ({addr[11:2], 2'b00})
    REG_RING: fmodel.ring.write_ring(w, written[7:0], strb[0]);
    REG_LINK: fmodel.ring.clear_changed(w, written[11:8]);
    REG_IRQ_STATUS: if (written[IRQ_LINK]) fmodel.ring.clear_irq_link(w);
    default: ;
  endcase
endfunction

// Reset the block and the frame-side environment, with the links at a level
task automatic frame_setup(logic [MAX_PORTS-1:0] link_level = '1);
  fmodel = new(NUM_PORTS, LOOP_DIFF_EN, GBE_EN, RING_EN, FWD_DEFAULT, RFWD_DEFAULT);
  ftime  = new();
  fstim.delete();
  fspeed.delete();
  flink.delete();
  fcirc.delete();
  fexp_ring_addr.delete();
  fexp_ring_edge.delete();
  frame_link_level = link_level;
  tb_if.link = link_level;
  frame_link_reset = 1'b0;
  fexp_rdata.delete();
  fexp_known.delete();
  frame_reads_checked = 0;
  frame_reads_skipped = 0;
  frame_bytes_sent = 0;
  clk_rst.reset(8);
  frame_reset_edge = tb_if.cycle + 1;
  frame_anchor_after_reset();
  fmodel.id_value = frame_id_value();
  fmodel.id_known = 1'b1;
  frame_env_on = 1'b1;
endtask

// ID register of this build, from the host-interface section
function automatic logic [31:0] frame_id_value();
  logic [31:0] value;
  value = '0;
  value[2:0] = 3'(NUM_PORTS);
  value[5:4] = 2'(NUM_LATCH);
  value[8] = SYNC1_EN;
  value[9] = FINE_EN;
  value[10] = HOLDOVER_EN;
  value[11] = LOOP_DIFF_EN;
  value[12] = GBE_EN;
  value[13] = RING_EN;
  value[14] = ptp_build();
  value[23:16] = SPEC_VERSION;
  value[31:24] = SPEC_ID_MAGIC;
  return value;
endfunction

// Time after reset, as the time-base section gives it
function automatic void frame_anchor_after_reset();
  ftime.anchor(frame_reset_edge, '0);
endfunction

// Wait until every scheduled event has been sampled and checked
task automatic frame_drain();
  while (fstim.size() != 0 || fexp_rdata.size() != 0 || flink.size() != 0) @(negedge clk);
  clk_rst.clocks(2);
endtask

// Return the edge after which the schedule is free
function automatic longint unsigned frame_last_scheduled();
  longint unsigned last;
  last = tb_if.cycle + 1;
  foreach (fstim[e]) if (e > last) last = e;
  return last;
endfunction

// Schedule one frame: port-0 start of frame, datagrams, returns and frame end
function automatic longint unsigned frame_send(longint unsigned sof_edge, logic [4:0] code,
                                               odc_datagram_t dgs[$], int end_byte, bit ok,
                                               odc_fpu fpu, bit gbe = 1'b0);
  odc_slot_t slots[$];
  frame_put_sof(0, sof_edge, code, gbe);
  fpu.build(dgs, end_byte, ok, slots);
  foreach (slots[i]) frame_put_slot(sof_edge + longint'(slots[i].at), slots[i]);
  return sof_edge + longint'(slots[$].at);
endfunction

// Datagram helpers
function automatic odc_datagram_t frame_dg_read(logic [11:0] addr, int len, int first_byte);
  odc_datagram_t dg;
  dg.first_byte = first_byte;
  dg.addr = addr;
  dg.len = len;
  dg.rd = 1'b1;
  dg.wr = 1'b0;
  dg.wdata.delete();
  return dg;
endfunction

function automatic odc_datagram_t frame_dg_write(logic [11:0] addr, logic [63:0] data, int len,
                                                 int first_byte, bit also_read = 1'b0);
  odc_datagram_t dg;
  dg.first_byte = first_byte;
  dg.addr = addr;
  dg.len = len;
  dg.rd = also_read;
  dg.wr = 1'b1;
  dg.wdata.delete();
  for (int i = 0; i < len; i++) dg.wdata.push_back(data[8*i+:8]);
  return dg;
endfunction

// Register helpers

// Write a register and return the edge that ends its clock on the register path
task automatic frame_apb_write(logic [11:0] addr, logic [31:0] data,
                               output longint unsigned path_edge);
  logic slverr;
  apb.write(addr, data, 4'hF, slverr);
  chk.check(slverr === 1'b0, $sformatf("APB write 0x%03h accepted", addr));
  path_edge = apb.last.setup_edge + longint'(apb.last.waits);
endtask

task automatic frame_apb_read(logic [11:0] addr, output logic [31:0] data,
                              output longint unsigned path_edge);
  logic slverr;
  apb.read(addr, data, slverr);
  chk.check(slverr === 1'b0, $sformatf("APB read 0x%03h accepted", addr));
  path_edge = apb.last.setup_edge + longint'(apb.last.waits);
endtask

// Compare a register with the model; a value the model leaves open fails
// when strict is set and is only counted otherwise
int unsigned frame_regs_open;

task automatic frame_check_reg(string what, logic [11:0] addr, bit strict = 1'b1);
  logic [31:0] data;
  logic [31:0] expected;
  bit known;
  longint unsigned path_edge;
  frame_apb_read(addr, data, path_edge);
  expected = fmodel.observe_reg(addr, path_edge, data, known);
  if (!known) begin
    frame_regs_open++;
    if (strict) chk.check(1'b0, $sformatf("%s (0x%03h): model has no settled value", what, addr));
    return;
  end
  chk.check_eq($sformatf("%s (0x%03h)", what, addr), data, expected);
endtask

// Compare the receive-time registers with the model
task automatic frame_check_rx(string what, bit strict = 1'b1);
  chk.note($sformatf(
           "%s: expect RX_STATUS 0x%04h LOOP1 0x%08h LOOP2 0x%08h LOOP3 0x%08h",
           what,
           fmodel.rx_status(),
           fmodel.loopk[1],
           fmodel.loopk[2],
           fmodel.loopk[3]
           ));
  frame_check_reg({what, " RX_ARM"}, REG_RX_ARM, strict);
  frame_check_reg({what, " RX_STATUS"}, REG_RX_STATUS, strict);

  // A measurement flagged INVALID leaves its values unspecified
  if (fmodel.rx_invalid) begin
    chk.note($sformatf("%s: measurement flagged INVALID, its values are not compared", what));
    return;
  end
  frame_check_reg({what, " RX0_LO"}, REG_RX0_LO, strict);
  frame_check_reg({what, " RX0_HI"}, REG_RX0_HI, strict);
  frame_check_reg({what, " RX1"}, REG_RX1, strict);
  frame_check_reg({what, " RX2"}, REG_RX2, strict);
  frame_check_reg({what, " RX3"}, REG_RX3, strict);
  frame_check_reg({what, " RX_FRAC"}, REG_RX_FRAC, strict);
  frame_check_reg({what, " LOOP1"}, REG_LOOP1, strict);
  frame_check_reg({what, " LOOP2"}, REG_LOOP2, strict);
  frame_check_reg({what, " LOOP3"}, REG_LOOP3, strict);
endtask

// Compare the datagram-engine registers with the model
task automatic frame_check_dg(string what, bit strict = 1'b1);
  chk.note($sformatf(
           "%s: expect DG_STATUS 0x%02h TIME_DIFF 0x%08h DELAY 0x%08h",
           what,
           fmodel.dg_status,
           fmodel.time_diff,
           fmodel.delay
           ));
  frame_check_reg({what, " DELAY"}, REG_DELAY, strict);
  frame_check_reg({what, " TIME_DIFF"}, REG_TIME_DIFF, strict);
  frame_check_reg({what, " OFFSET_LO"}, REG_OFFSET_LO, strict);
  frame_check_reg({what, " OFFSET_HI"}, REG_OFFSET_HI, strict);
  frame_check_reg({what, " DG_STATUS"}, REG_DG_STATUS, strict);
  frame_check_reg({what, " DG_IGNORED"}, REG_DG_IGNORED, strict);
  frame_check_irq(what, strict);
endtask

// Compare the frame-side interrupt bits with the model and clear them
task automatic frame_check_irq(string what, bit strict = 1'b1);
  logic [31:0] data;
  logic [31:0] expected;
  logic [31:0] mask;
  bit known;
  longint unsigned path_edge;
  frame_apb_read(REG_IRQ_STATUS, data, path_edge);
  fmodel.resolve(path_edge);
  mask = '0;
  mask[IRQ_RX_DONE] = 1'b1;
  mask[IRQ_TIME_DIFF] = 1'b1;
  mask[IRQ_DG_ERR] = 1'b1;
  expected = fmodel.observe_irq(mask, data, known, path_edge);
  if (path_edge < fmodel.settle[REG_IRQ_STATUS[11:3]] || !known) begin
    frame_regs_open++;
    if (strict) chk.check(1'b0, $sformatf("%s IRQ_STATUS: model has no settled value", what));
  end else begin
    chk.check_eq($sformatf("%s IRQ_STATUS frame bits", what), data & mask, expected & mask);
  end
  frame_apb_write(REG_IRQ_STATUS, mask, path_edge);
  fmodel.host_clear_irq(path_edge, mask);
endtask

// Clear every DG_STATUS bit
task automatic frame_clear_dg_status();
  longint unsigned path_edge;
  frame_apb_write(REG_DG_STATUS, 32'hFF, path_edge);
  fmodel.host_clear_dg_status(path_edge, 8'hFF);
endtask

task automatic frame_write_delay(logic [31:0] value);
  longint unsigned path_edge;
  frame_apb_write(REG_DELAY, value, path_edge);
  fmodel.host_write_delay(path_edge, value);
endtask

task automatic frame_write_fwd(int port, logic [31:0] value);
  longint unsigned path_edge;
  frame_apb_write(REG_FWD1 + 12'(4 * (port - 1)), value, path_edge);
  fmodel.host_write_fwd(path_edge, port, value);
endtask

// Write OFFSET low then high; the time steps three clocks after the high word
task automatic frame_write_offset(logic [63:0] value);
  longint unsigned path_edge;
  frame_apb_write(REG_OFFSET_LO, value[31:0], path_edge);
  frame_apb_write(REG_OFFSET_HI, value[63:32], path_edge);
  fmodel.host_write_offset(path_edge, value);
  frame_take_steps();
endtask

// Host step of system time; it lands three clocks after its register-path clock
task automatic frame_host_step(logic [63:0] delta);
  longint unsigned path_edge;
  frame_apb_write(REG_STEP_LO, delta[31:0], path_edge);
  frame_apb_write(REG_STEP_HI, delta[63:32], path_edge);
  if (delta != '0) begin
    ftime.step(path_edge + 3, path_edge + 3, delta);
    fmodel.step(path_edge + 3, path_edge + 3);
  end
endtask

// Host load of system time; it lands three clocks after its register-path clock
task automatic frame_host_load(logic [63:0] value);
  longint unsigned path_edge;
  frame_apb_write(REG_LOAD_LO, value[31:0], path_edge);
  frame_apb_write(REG_LOAD_HI, value[63:32], path_edge);
  ftime.load(path_edge + 3, path_edge + 3, {value, 32'h0});
  fmodel.step(path_edge + 3, path_edge + 3);
endtask

// Host arm, pending until the next port-0 start of frame
task automatic frame_host_arm();
  longint unsigned path_edge;
  frame_apb_write(REG_RX_ARM, 32'h1, path_edge);
  fmodel.host_arm(path_edge);
endtask

// Load the time and write DELAY and OFFSET, so the model and the block agree again
task automatic frame_resync(logic [63:0] load_ns, logic [31:0] delay_value,
                            logic [63:0] offset_value);
  longint unsigned path_edge;
  frame_apb_write(REG_OFFSET_LO, offset_value[31:0], path_edge);
  frame_apb_write(REG_OFFSET_HI, offset_value[63:32], path_edge);
  if (offset_value != fmodel.offset) fmodel.step(path_edge + 3, path_edge + 3);
  fmodel.offset = offset_value;
  fmodel.offset_in_force = offset_value;
  fmodel.unsettle(REG_OFFSET_LO, path_edge + 1);
  frame_write_delay(delay_value);
  clk_rst.clocks(SEQ_BUDGET + 10);
  frame_apb_write(REG_LOAD_LO, load_ns[31:0], path_edge);
  frame_apb_write(REG_LOAD_HI, load_ns[63:32], path_edge);
  ftime.load(path_edge, path_edge + 3, {load_ns, 32'h0});
  fmodel.step(path_edge + 3, path_edge + 3);
  clk_rst.clocks(10);
endtask

// Compensated time that a frame sampled at an edge will have
function automatic ts_t frame_predict_comp(longint unsigned sof_edge, logic [4:0] code,
                                           bit gbe = 1'b0);
  ts_t t0;
  ts_t comp;
  ts_t local_time;
  odc_frame_model::frame_job(ftime.raw(sof_edge), code, fmodel.delay, fmodel.offset_in_force, t0,
                             comp, local_time, gbe && GBE_EN);
  return comp;
endfunction

// Drain the schedule and print the frame-side summary
task automatic frame_finish();
  frame_drain();
  chk.note($sformatf(
           "%0d bytes sent, %0d read bytes checked, %0d not predicted",
           frame_bytes_sent,
           frame_reads_checked,
           frame_reads_skipped
           ));
  chk.note($sformatf(
           "status clears: %0d left a bit for its later set, %0d left one open, %0d bits read",
           fmodel.clears_kept,
           fmodel.clears_open,
           fmodel.clears_decided
           ));
  frame_env_on = 1'b0;
  tb_if.idle_inputs();
  frame_link_level = '1;
endtask

// Frame tests

// Inserted system time: reads of every byte order and delay, bit-exact
task automatic frame_systime_read();
  odc_fpu fpu;
  longint unsigned at;
  int frames;
  frames = 24;
  frame_setup();
  fpu = new(42, 1'b0);
  at  = tb_if.cycle + 60;

  // Read outside a frame after reset returns zero
  begin
    odc_slot_t slot;
    slot = '{
        at: 0,
        frame_end: 1'b0,
        ok: 1'b0,
        addr: REG_SYSTIME_LO,
        rd: 1'b1,
        wr: 1'b0,
        wdata: 8'h00
    };
    frame_put_slot(at, slot);
    at += 10;
  end

  for (int f = 0; f < frames; f++) begin
    odc_datagram_t dgs[$];
    logic [31:0] delay_value;
    longint unsigned done;

    // Write a new delay between frames
    delay_value = (f % 3 == 0) ? $urandom : $urandom_range(20000);
    if (f == 5) delay_value = 32'h0000_0000;
    if (f == 6) delay_value = 32'hFFFF_FFFF;
    clk_rst.before_edge(at);
    frame_write_delay(delay_value);
    at = tb_if.cycle + 8;

    // Read all 8 bytes, then the low 4 bytes and single bytes out of order
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 10 + (f % 7)));
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 4, 30 + (f % 5)));
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO + 12'd7, 1, 40));
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO + 12'd2, 1, 41));
    done = frame_send(at, 4'(f), dgs, 60, f % 4 != 3, fpu);

    // Read once after the frame end, outside any frame
    begin
      odc_slot_t slot;
      slot = '{
          at: 0,
          frame_end: 1'b0,
          ok: 1'b0,
          addr: REG_SYSTIME_LO + 12'd1,
          rd: 1'b1,
          wr: 1'b0,
          wdata: 8'h00
      };
      frame_put_slot(done + 5, slot);
    end
    at = done + 43 + $urandom_range(100);
    chk.note($sformatf("frame %0d delay 0x%08h queued", f, delay_value));
  end
  frame_finish();
  chk.check(frame_reads_checked == 15 * frames + 1, "every inserted byte predicted");
  clk_rst.clocks(60);
  frame_check_dg("after reads", 1'b1);
endtask

// Time differences from 4- and 8-byte reference writes, with saturation
task automatic frame_tdiff();
  odc_fpu fpu;
  longint unsigned at;
  int cases;
  frame_setup();
  fpu = new(42, 1'b0);
  frame_write_delay(32'h0001_2345);
  at = tb_if.cycle + 60;
  cases = 40;
  for (int f = 0; f < cases; f++) begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    logic [3:0] code;
    ts_t comp;
    logic [63:0] written;
    longint signed delta_ns;
    int len;
    string kind;

    // Pick the written time around the frame's compensated time
    code = 4'($urandom);
    comp = frame_predict_comp(at, code);
    case (f % 8)
      0: begin
        delta_ns = longint'($urandom_range(2000)) - 1000;
        kind = "small";
      end
      1: begin
        delta_ns = 0;
        kind = "zero";
      end
      2: begin
        delta_ns = -1;
        kind = "minus one";
      end
      3: begin
        delta_ns = 64'sd8388607;
        kind = "edge of range";
      end
      4: begin
        delta_ns = -64'sd8388608;
        kind = "other edge";
      end
      5: begin
        delta_ns = 64'sd9000000 + longint'($urandom_range(100000));
        kind = "beyond";
      end
      6: begin
        delta_ns = -64'sd9000000 - longint'($urandom_range(100000));
        kind = "beyond neg";
      end
      default: begin
        delta_ns = longint'($urandom) - 64'sd2147483648;
        kind = "wide";
      end
    endcase
    written = comp[71:8] - 64'(delta_ns);
    len = (f % 2 == 0) ? 8 : 4;
    if (f >= 32) begin
      // Four-byte writes whose low word wraps against the frame time
      len = 4;
      written = {32'h0, 32'hFFFF_FFFF - 32'($urandom_range(5000))};
      kind = "low word wrap";
    end
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 8));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, written, len, 20));
    done = frame_send(at, code, dgs, 40, 1'b1, fpu);
    chk.note($sformatf("case %0d: %0d-byte %s write 0x%016h", f, len, kind, written));

    // Check the difference and the status once the job is done
    clk_rst.before_edge(done + 60);
    frame_check_reg("time difference", REG_TIME_DIFF);
    frame_check_reg("status", REG_DG_STATUS);
    frame_clear_dg_status();
    at = tb_if.cycle + 50;
  end

  // Partial reference writes are ignored with PARTIAL
  for (int f = 0; f < 4; f++) begin
    odc_datagram_t   dgs  [$];
    longint unsigned done;
    case (f)
      0: dgs.push_back(frame_dg_write(REG_SYSTIME_LO, 64'h1122_3344_5566_7788, 6, 20));
      1: dgs.push_back(frame_dg_write(REG_SYSTIME_LO + 12'd4, 64'h1122_3344, 4, 20));
      2: dgs.push_back(frame_dg_write(REG_SYSTIME_LO + 12'd1, 64'h11_2233_4455_6677, 7, 20));
      default: dgs.push_back(frame_dg_write(REG_SYSTIME_LO, 64'h11_2233, 3, 20));
    endcase
    done = frame_send(at, 4'($urandom), dgs, 40, 1'b1, fpu);
    chk.note($sformatf("partial case %0d", f));
    clk_rst.before_edge(done + 60);
    frame_check_reg("time difference kept", REG_TIME_DIFF);
    frame_check_reg("status PARTIAL", REG_DG_STATUS);
    frame_clear_dg_status();
    at = tb_if.cycle + 50;
  end

  // A repeated byte replaces the earlier one
  begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    logic [3:0] code;
    ts_t comp;
    code = 4'd9;
    comp = frame_predict_comp(at, code);
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, 64'hDEAD_BEEF, 4, 20));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'd77, 8, 30));
    done = frame_send(at, code, dgs, 50, 1'b1, fpu);
    chk.note("repeated reference bytes");
    clk_rst.before_edge(done + 60);
    frame_check_reg("time difference of the last bytes", REG_TIME_DIFF);
    frame_check_reg("status", REG_DG_STATUS);
  end
  frame_finish();
  chk.check(fmodel.diffs_applied >= 40, "every difference case applied");
endtask

// Delivery of a difference in clock F + 43: TIME_DIFF before and after it,
// and STALE for a step strobe on either side of the frame end and of the
// delivery clock
task automatic frame_tdiff_delivery();
  odc_fpu fpu;
  longint unsigned at;
  string names[$] = '{"no step", "step in the frame end clock", "step one clock after the frame end",
                      "step in the delivery clock", "step one clock after delivery",
                      "4-byte write, no step", "saturated difference, no step"};
  frame_setup();
  fpu = new(42, 1'b0);
  frame_write_delay(32'h0000_0480);
  at = tb_if.cycle + 80;
  foreach (names[k]) begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    longint unsigned deliver;
    longint unsigned strobe;
    longint unsigned path_edge;
    logic [3:0] code;
    ts_t comp;
    logic [63:0] written;

    // Reference write a few hundred units from the compensated time
    code = 4'($urandom);
    comp = frame_predict_comp(at, code);
    written = comp[71:8] - 64'(k + 2);
    if (k == 6) written = comp[71:8] - 64'd9_000_000;
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, written, (k == 5) ? 4 : 8, 3));
    done = frame_send(at, code, dgs, 14, 1'b1, fpu);
    deliver = done + odc_frame_model::TDIFF_DELIVERY;
    chk.note($sformatf("%s: frame end at edge %0d, delivery in clock %0d", names[k], done, deliver));

    // A host step whose strobe comes in the chosen clock
    strobe = 0;
    case (k)
      1: strobe = done;
      2: strobe = done + 1;
      3: strobe = deliver;
      4: strobe = deliver + 1;
      default: ;
    endcase
    if (strobe != 0) begin
      frame_apb_write(REG_STEP_LO, 32'd3, path_edge);
      clk_rst.before_edge(strobe - 4);
      frame_apb_write(REG_STEP_HI, 32'd0, path_edge);
      chk.check_eq("STEP_HI path clock", path_edge, strobe - 3);
      ftime.step(strobe, strobe, 64'd3);
      fmodel.step(strobe, strobe);
    end

    // TIME_DIFF holds its old value in the delivery clock and shows the new
    // one from the next
    if (tb_if.cycle + 2 <= deliver) begin
      clk_rst.before_edge(deliver - 1);
      frame_check_reg({names[k], ": TIME_DIFF in the delivery clock"}, REG_TIME_DIFF);
      chk.check_eq("TIME_DIFF read path clock", apb.last.setup_edge + apb.last.waits, deliver);
    end else begin
      clk_rst.before_edge(deliver);
    end
    frame_check_reg({names[k], ": TIME_DIFF after delivery"}, REG_TIME_DIFF);
    frame_check_reg({names[k], ": DG_STATUS after delivery"}, REG_DG_STATUS);
    clk_rst.clocks(4);
    frame_check_irq(names[k]);
    frame_check_dg(names[k]);
    frame_clear_dg_status();
    at = tb_if.cycle + 60;
  end
  frame_finish();
  chk.check(fmodel.diffs_applied >= 4, "differences delivered");
endtask

// Datagram commit and APB write of DELAY or OFFSET meeting around one clock
task automatic frame_meet();
  odc_fpu fpu;
  longint unsigned at;
  frame_setup();
  fpu = new(42, 1'b0);
  at  = tb_if.cycle + 300;

  for (int r = -3; r <= 3; r++) begin
    for (int which = 0; which < 2; which++) begin
      odc_datagram_t dgs[$];
      longint unsigned done;
      logic [63:0] dg_value;
      logic [63:0] host_value;
      logic [63:0] expected;
      longint unsigned path_edge;
      longint unsigned setup_edge;

      // Start every round from a known time, delay and offset
      clk_rst.before_edge(at - 200);
      frame_resync(64'h0000_0001_0000_0000 + 64'($urandom), 32'h100, 64'h0);
      at = tb_if.cycle + 300;
      dg_value = {$urandom, $urandom};
      host_value = {$urandom, $urandom};
      if (which == 0) begin
        // Datagram writes the two low bytes of DELAY, the host all four
        dgs.push_back(frame_dg_write(REG_DELAY, dg_value, 2, 20));
        expected = (r <= 0) ? {32'h0, host_value[31:16], dg_value[15:0]} : {32'h0, host_value[31:0]};
      end else begin
        // Datagram writes all of OFFSET, the host stages its low word first
        dgs.push_back(frame_dg_write(REG_OFFSET_LO, dg_value, 8, 20));
        expected = (r <= 0) ? dg_value : host_value;
        frame_apb_write(REG_OFFSET_LO, host_value[31:0], path_edge);
      end
      done = frame_send(at, 4'($urandom), dgs, 40, 1'b1, fpu);
      chk.note($sformatf("%s: host setup at frame end plus %0d", which == 0 ? "DELAY" : "OFFSET", r
               ));

      // Start the host write so that its setup clock ends at done + r
      setup_edge = done + longint'(r);
      clk_rst.before_edge(setup_edge);
      if (which == 0) begin
        frame_apb_write(REG_DELAY, host_value[31:0], path_edge);
      end else begin
        frame_apb_write(REG_OFFSET_HI, host_value[63:32], path_edge);
      end
      chk.check_eq($sformatf("host setup edge for offset %0d", r), apb.last.setup_edge, setup_edge);

      // The commit competes in the clock after the frame end and holds off a
      // host write placed in that clock for one clock
      begin
        longint unsigned done_expected;
        done_expected = setup_edge + 2;
        if (r == 1) done_expected = setup_edge + 3;
        chk.check(apb.last.done_edge == done_expected, $sformatf(
                  "host write with setup at frame end %0d completes at edge %0d, expected %0d",
                  r,
                  apb.last.done_edge,
                  done_expected
                  ));
      end

      // The model saw the datagram commit; the outcome decides what stays
      if (which == 0) begin
        fmodel.host_write_delay(path_edge, expected[31:0]);
      end else begin
        fmodel.host_write_offset(path_edge > done ? path_edge : done + 2, expected);
        frame_take_steps();
      end
      clk_rst.before_edge(tb_if.cycle + 70);
      frame_check_reg("DELAY after meeting", REG_DELAY);
      frame_check_reg("OFFSET_LO after meeting", REG_OFFSET_LO);
      frame_check_reg("OFFSET_HI after meeting", REG_OFFSET_HI);
      at = tb_if.cycle + 60;
      begin
        logic [31:0] seen;
        frame_apb_read(which == 0 ? REG_DELAY : REG_OFFSET_LO, seen, path_edge);
        chk.note($sformatf(
                 "outcome: %s value stays (0x%08h; datagram 0x%08h, host 0x%08h)",
                 seen == host_value[31:0] ? "host" : "datagram",
                 seen,
                 dg_value[31:0],
                 host_value[31:0]
                 ));
      end

      // The time must carry the sum of the offset steps
      begin
        odc_datagram_t reads[$];
        reads.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 5));
        done = frame_send(at, 4'($urandom), reads, 20, 1'b1, fpu);
        at   = done + 300;
      end
    end
  end
  frame_finish();
  clk_rst.clocks(60);
  frame_check_dg("after meetings");
endtask

// Bad and aborted frames discard staged writes and the difference
task automatic frame_bad_abort();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  frame_write_delay(32'h0000_4000);
  at = tb_if.cycle + 60;

  // Good frame first, so TIME_DIFF holds a value
  begin
    odc_datagram_t dgs[$];
    ts_t comp;
    comp = frame_predict_comp(at, 4'd3);
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'd100, 8, 10));
    done = frame_send(at, 4'd3, dgs, 30, 1'b1, fpu);
    clk_rst.before_edge(done + 60);
    frame_check_dg("good frame");
    at = tb_if.cycle + 50;
  end

  // Bad frame with delay, offset and reference writes
  begin
    odc_datagram_t dgs[$];
    dgs.push_back(frame_dg_write(REG_DELAY, 64'h0000_7777, 4, 10));
    dgs.push_back(frame_dg_write(REG_OFFSET_LO, 64'h0000_0000_1234_5678, 8, 15));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, 64'h0000_0000_0000_1000, 8, 25));
    done = frame_send(at, 4'd7, dgs, 40, 1'b0, fpu);
    chk.note("bad frame sent");
    clk_rst.before_edge(done + 60);
    frame_check_dg("bad frame");
    frame_clear_dg_status();
    at = tb_if.cycle + 50;
  end

  // Frame aborted by the next port-0 start of frame; the new frame ends good
  begin
    odc_datagram_t dgs[$];
    odc_datagram_t dgs2[$];
    longint unsigned abort_edge;
    ts_t comp;
    dgs.push_back(frame_dg_write(REG_DELAY, 64'h0000_5555, 4, 10));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, 64'h0000_0000_0000_2000, 8, 20));
    begin
      odc_slot_t slots[$];
      frame_put_sof(0, at, 4'd1);
      fpu.build(dgs, 40, 1'b1, slots);
      // Drop the frame end so that the next start of frame aborts the frame
      void'(slots.pop_back());
      foreach (slots[i]) frame_put_slot(at + longint'(slots[i].at), slots[i]);
      abort_edge = at + longint'(slots[$].at) + 60;
    end
    comp = frame_predict_comp(abort_edge, 4'd11);
    dgs2.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 5));
    dgs2.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] + 64'd250, 8, 15));
    done = frame_send(abort_edge, 4'd11, dgs2, 30, 1'b1, fpu);
    chk.note("aborted frame sent");
    clk_rst.before_edge(done + 60);
    frame_check_dg("aborted frame");
    frame_clear_dg_status();
    at = tb_if.cycle + 50;
  end

  frame_finish();
endtask

// Frame end in the same clock as a port-0 start of frame, which the
// specification treats as an abort; it breaks the byte-interface spacing, so
// the input-spacing assertions are off
task automatic frame_end_meets_sof();
  odc_fpu fpu;
  longint unsigned at;
  frame_setup();
  frame_spacing_asserts_off();
  fpu = new(42, 1'b0);
  frame_write_delay(32'h0000_4000);
  at = tb_if.cycle + 60;
  // Frame end in the same clock as the next port-0 start of frame
  begin
    odc_datagram_t dgs[$];
    odc_slot_t slots[$];
    longint unsigned end_edge;
    dgs.push_back(frame_dg_write(REG_DELAY, 64'h0000_6666, 4, 10));
    frame_put_sof(0, at, 4'd2);
    fpu.build(dgs, 40, 1'b1, slots);
    foreach (slots[i]) frame_put_slot(at + longint'(slots[i].at), slots[i]);
    end_edge = at + longint'(slots[$].at);
    frame_put_sof(0, end_edge, 4'd4);
    begin
      odc_slot_t fe;
      fe = '{at: 0, frame_end: 1'b1, ok: 1'b1, addr: 12'h0, rd: 1'b0, wr: 1'b0, wdata: 8'h0};
      frame_put_slot(end_edge + 100, fe);
    end
    chk.note("frame end meets the next start of frame");
    clk_rst.before_edge(end_edge + 160);
    frame_check_reg("DELAY kept", REG_DELAY);
    frame_check_reg("TIME_DIFF kept", REG_TIME_DIFF);
    begin
      logic [31:0] data;
      longint unsigned path_edge;
      frame_apb_read(REG_DG_STATUS, data, path_edge);
      chk.check_eq("DG_STATUS after a frame end that meets a start of frame: ABORT alone",
                   data[7:0], 8'h08);
    end
  end
  frame_finish();
endtask

// Inputs that break the byte-interface spacing: the block flags SPACING and
// processes them as usual. The input-spacing assertions of the datagram engine
// are switched off for this test only, because they flag the stimulus itself.
task automatic frame_spacing();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  frame_spacing_asserts_off();
  at = tb_if.cycle + 60;

  // A byte strobe 20 clocks after the port-0 start of frame
  begin
    odc_datagram_t dgs[$];
    odc_slot_t slots[$];
    dgs.push_back(frame_dg_write(REG_DELAY, 64'h0000_3456, 4, 0));
    fpu.lead = 20;
    fpu.build(dgs, 10, 1'b1, slots);
    fpu.lead = 42;
    frame_put_sof(0, at, 4'd5);
    foreach (slots[i]) frame_put_slot(at + longint'(slots[i].at), slots[i]);
    done = at + longint'(slots[$].at);
    chk.note("byte strobe 20 clocks after the start of frame");
    clk_rst.before_edge(done + 60);
    fmodel.dg_error(1, done);
    frame_check_dg("early byte");
    frame_clear_dg_status();
    at = tb_if.cycle + 60;
  end

  // A frame end 30 clocks after the port-0 start of frame
  begin
    odc_slot_t fe;
    frame_put_sof(0, at, 4'd6);
    fe = '{at: 0, frame_end: 1'b1, ok: 1'b1, addr: 12'h0, rd: 1'b0, wr: 1'b0, wdata: 8'h0};
    frame_put_slot(at + 30, fe);
    chk.note("frame end 30 clocks after the start of frame");
    clk_rst.before_edge(at + 100);
    fmodel.dg_error(1, at + 30);
    frame_check_dg("early frame end");
    frame_clear_dg_status();
    at = tb_if.cycle + 60;
  end

  // A port-0 start of frame 20 clocks after a frame end
  begin
    odc_datagram_t dgs[$];
    done = frame_send(at, 4'd7, dgs, 10, 1'b1, fpu);
    at   = done + 20;
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 2));
    dgs.push_back(frame_dg_write(REG_OFFSET_LO, 64'h0000_0000_0000_0100, 8, 12));
    done = frame_send(at, 4'd8, dgs, 30, 1'b1, fpu);
    chk.note("start of frame 20 clocks after a frame end");
    clk_rst.before_edge(done + 100);
    fmodel.dg_error(1, at);
    frame_check_dg("late start of frame");
    frame_clear_dg_status();
    at = tb_if.cycle + 60;
  end
  frame_finish();
endtask

// Switch off the assertions that check the byte-interface spacing of the input.
// A netlist has neither the assertions nor the inner names, so the gate-level
// file list defines ODC_GATE_LEVEL to leave out every such call.
task automatic frame_spacing_asserts_off();
`ifndef ODC_GATE_LEVEL
  $assertoff(0, dut.u_dgram.a_byte_after_sof);
  $assertoff(0, dut.u_dgram.a_end_after_sof);
  $assertoff(0, dut.u_dgram.a_sof_after_end);
`endif
endtask

// A datagram that reads and writes system time, on a normal and a reference node
task automatic frame_ref_rw();
  odc_fpu fpu;
  longint unsigned at;
  frame_setup();
  fpu = new(42, 1'b0);
  frame_write_delay(32'h0000_0A80);
  at = tb_if.cycle + 60;
  for (int f = 0; f < 8; f++) begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    ts_t comp;
    logic [3:0] code;
    longint unsigned path_edge;

    // Make the node the reference for the second half
    if (f == 4) begin
      clk_rst.before_edge(at - 30);
      frame_apb_write(REG_CTRL, 32'h2, path_edge);
      fmodel.reference = 1'b1;
    end
    code = 4'($urandom);
    comp = frame_predict_comp(at, code);
    dgs.push_back(frame_dg_write(
                  REG_SYSTIME_LO, comp[71:8] + 64'(f * 37) - 64'd100, (f % 2 == 0) ? 8 : 4, 12, 1'b1
                  ));
    // Read and write OFFSET in one datagram: the read sees the old value
    dgs.push_back(frame_dg_write(REG_OFFSET_LO, 64'(f + 1) * 64'd1000, 8, 30, 1'b1));
    done = frame_send(at, code, dgs, 50, 1'b1, fpu);
    chk.note($sformatf(
             "frame %0d reads and writes system time%s", f, f >= 4 ? " on the reference node" : ""
             ));
    clk_rst.before_edge(done + 80);
    frame_check_dg("after read-write frame");
    at = tb_if.cycle + 60;
  end
  frame_finish();
endtask

// Schedule a port return as the PHY delivers it, in clocks after the port-0 edge
function automatic void frame_return(int port, longint unsigned sof_edge, int after,
                                     logic [3:0] code);
  frame_put_sof(port, sof_edge + longint'(after), code);
endfunction

// Loop differences across a 32-bit wrap of the nanoseconds
task automatic frame_wrap32();
  odc_fpu fpu;
  longint unsigned at;
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 40000 + 123));

  for (int c = 0; c < 6; c++) begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    logic [95:0] now;
    logic [63:0] target;
    logic [63:0] delta;
    int before_ns;
    at = tb_if.cycle + 200;

    // Move the time so the port-0 edge sits just below a 2^32 ns boundary
    before_ns = (c < 3) ? 10 + c * 300 : 1 + c;
    target = {32'(c + 1), 32'h0} - 64'(before_ns);
    now = ftime.at(at);
    delta = target - now[95:32];
    clk_rst.before_edge(tb_if.cycle + 4);
    if (c % 2 == 0) begin
      frame_host_step(delta);
    end else begin
      frame_write_offset(fmodel.offset + delta);
    end
    if (at < tb_if.cycle + SEQ_BUDGET + 60) $error("wrap case %0d: the step came too late", c);
    now = ftime.at(at);
    chk.note($sformatf("case %0d: port-0 edge at %0h ns", c, now[95:32]));

    // Arm by datagram; ports return just after the boundary and later
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 34));
    if (NUM_PORTS > 1) frame_return(1, at, 2 + c, 4'($urandom));
    if (NUM_PORTS > 2) frame_return(2, at, 700, 4'($urandom));
    if (NUM_PORTS > 3) frame_return(3, at, 1600 + c, 4'($urandom));
    done = frame_send(at, 4'($urandom), dgs, 40, 1'b1, fpu);
    clk_rst.before_edge(done + 100);

    // Close the measurement with the next frame
    at = tb_if.cycle + 20;
    dgs.delete();
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    clk_rst.before_edge(at + 60);
    frame_check_rx("wrap");
    clk_rst.before_edge(done + 50);
  end
  frame_finish();
endtask

// Datagram and host arms against short and long loops
task automatic frame_arm();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  int arm_byte;
  int arm_clock;
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 1000 + 77));
  arm_byte = 34;
  arm_clock = fpu.byte_clock(arm_byte);
  at = tb_if.cycle + 60;

  for (int f = 0; f < 6; f++) begin
    odc_datagram_t dgs[$];
    // Port 1 returns before the arm byte, port 2 after it, port 3 in some frames
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 10));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, arm_byte));
    if (NUM_PORTS > 1) frame_return(1, at, 530 + f, 4'($urandom));
    if (NUM_PORTS > 2) frame_return(2, at, arm_clock + 900 + 3 * f, 4'($urandom));
    if (NUM_PORTS > 3 && f % 2 == 0) frame_return(3, at, arm_clock + 1, 4'($urandom));
    // A second return on port 1 is not the first one and is ignored
    if (NUM_PORTS > 1) frame_return(1, at, 600 + f, 4'($urandom));
    done = frame_send(at, 4'($urandom), dgs, 64, 1'b1, fpu);
    chk.note($sformatf("datagram arm, frame %0d", f));
    clk_rst.before_edge(at + arm_clock + 100);
    frame_check_reg("armed", REG_RX_ARM);
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 3000;
    // The next frame closes ports that did not come back and reads the results
    dgs.delete();
    dgs.push_back(frame_dg_read(REG_RX_ARM, 48, 4));
    done = frame_send(at, 4'($urandom), dgs, 60, 1'b1, fpu);
    clk_rst.before_edge(at + 60);
    frame_check_rx("datagram arm");
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 60;
  end

  // Host arm with the previous frame still returning
  for (int f = 0; f < 4; f++) begin
    odc_datagram_t dgs[$];
    longint unsigned next_sof;
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    if (NUM_PORTS > 2) frame_return(2, at, 2400, 4'($urandom));
    clk_rst.before_edge(at + 300);
    frame_host_arm();
    chk.note($sformatf("host arm with a frame in flight, round %0d", f));
    clk_rst.before_edge(tb_if.cycle + 10);
    frame_check_reg("pending", REG_RX_ARM);
    next_sof = at + 3000;
    if (NUM_PORTS > 1) frame_return(1, next_sof, 400 + f, 4'($urandom));
    if (NUM_PORTS > 2) frame_return(2, next_sof, 2400 + f, 4'($urandom));
    if (NUM_PORTS > 3) frame_return(3, next_sof, 900, 4'($urandom));
    dgs.push_back(frame_dg_read(REG_RX_ARM, 1, 20));
    done = frame_send(next_sof, 4'($urandom), dgs, 40, 1'b1, fpu);
    at   = next_sof + 3000;
    dgs.delete();
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    clk_rst.before_edge(at + 60);
    frame_check_rx("host arm");
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 60;
  end
  frame_finish();
  chk.check(fmodel.measurements_done >= 10, "every measurement completed in the model");
endtask

// Main path on one node: an inserted time read, a reference write and a
// measurement of ports 0 and 1, short enough for the gate-level netlists
task automatic frame_main_path();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  int arm_clock;
  int rounds;
  frame_setup();
  fpu = new(42, 1'b0);
  frame_write_delay(32'h0000_2A40);
  frame_write_fwd(1, 32'd1077);
  arm_clock = fpu.byte_clock(34);
  rounds = 4;
  at = tb_if.cycle + 60;

  for (int f = 0; f < rounds; f++) begin
    odc_datagram_t dgs[$];
    logic [3:0] code;
    ts_t comp;
    logic [63:0] written;
    int len;

    // Read the time, write a reference close to it and arm the ports
    code = 4'($urandom);
    comp = frame_predict_comp(at, code);
    written = comp[71:8] + 64'd300 - 64'(250 * f);
    len = (f % 2 == 0) ? 8 : 4;
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 8));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, written, len, 20));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 34));

    // Return port 1 before the arm byte in even rounds and after it in odd ones
    frame_return(1, at, (f % 2 == 0) ? 530 + f : arm_clock + 200 + f, 4'($urandom));
    done = frame_send(at, code, dgs, 44, 1'b1, fpu);
    chk.note($sformatf("round %0d: %0d-byte reference write 0x%016h", f, len, written));
    clk_rst.before_edge(done + 60);
    frame_check_dg("main path");

    // Close the measurement with the next frame, which reads the time again
    at = tb_if.cycle + 60;
    dgs.delete();
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO + 12'd2, 4, 4));
    done = frame_send(at, 4'($urandom), dgs, 20, 1'b1, fpu);
    clk_rst.before_edge(at + 60);
    frame_check_rx("main path");
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 60;
  end
  frame_finish();
  chk.check_eq("read bytes checked against the model", frame_reads_checked, 12 * rounds);
  chk.check_eq("differences applied in the model", fmodel.diffs_applied, rounds);
  chk.check_eq("measurements completed in the model", fmodel.measurements_done, rounds);
endtask

// Loop differences at and beyond the signed 32-bit range
task automatic frame_loop_range();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  at  = tb_if.cycle + 300;
  for (int round = 0; round < 4; round++) begin
    odc_datagram_t dgs[$];
    logic [3:0] code[MAX_PORTS];
    int after[MAX_PORTS];
    ts_t t0;
    foreach (code[k]) code[k] = 4'($urandom);
    after[1] = 200 + round;
    after[2] = 400 + 3 * round;
    after[3] = 700 + 5 * round;

    // Pick FWDk so the difference sits on or just past the range limits
    t0 = odc_frame_model::convert(ftime.raw(at), code[0], SOF_LATENCY);
    for (int k = 1; k < NUM_PORTS; k++) begin
      odc_port_result_t r;
      logic [39:0] span;
      logic [31:0] value;
      r = odc_frame_model::port_job(ftime.raw(at + longint'(after[k])), code[k], t0, 32'h0, 64'h0);
      span = r.loop[39:0];
      case ((k + round) % 4)
        0: value = 32'hFFFF_FFFF;
        1: value = span[31:0] + 32'h8000_0000;
        2: value = span[31:0] + 32'h8000_0001;
        default: value = span[31:0] + 32'h7FFF_FFFF;
      endcase
      clk_rst.before_edge(at - 100 + longint'(10 * k));
      frame_write_fwd(k, value);
    end
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
    for (int k = 1; k < NUM_PORTS; k++) frame_return(k, at, after[k], code[k]);
    done = frame_send(at, code[0], dgs, 30, 1'b1, fpu);
    chk.note($sformatf("round %0d: forwarding constants near the range limits", round));
    clk_rst.before_edge(done + 60);
    frame_check_rx("loop range");
    at = tb_if.cycle + 300;
  end
  frame_finish();
endtask

// Host step in mid-frame: the difference is dropped and the measurement flagged
task automatic frame_step_mid();
  odc_fpu fpu;
  longint unsigned at;
  frame_setup();
  fpu = new(42, 1'b0);
  at  = tb_if.cycle + 60;
  // A good difference first, so a dropped one shows
  begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    ts_t comp;
    comp = frame_predict_comp(at, 4'd8);
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'd300, 8, 10));
    done = frame_send(at, 4'd8, dgs, 30, 1'b1, fpu);
    clk_rst.before_edge(done + 60);
    frame_check_dg("before the steps");
    at = tb_if.cycle + 60;
  end

  for (int f = 0; f < 8; f++) begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    ts_t comp;
    comp = frame_predict_comp(at, 4'd5);
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 4));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 6));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'd20, (f % 2 == 0) ? 8 : 4, 40));
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 50));
    if (NUM_PORTS > 1) frame_return(1, at, 200, 4'($urandom));
    if (NUM_PORTS > 2) frame_return(2, at, 1500, 4'($urandom));
    done = frame_send(at, 4'd5, dgs, 64, 1'b1, fpu);

    // Step after the first read and before the port-2 return and the reference write
    clk_rst.before_edge(at + 900);
    case (f)
      0, 1: frame_host_step(64'd5000);
      2, 3: frame_host_step(-64'd777);
      4: frame_host_load(64'h0000_0123_4567_89AB);
      5: frame_host_step(64'd0);
      6: frame_write_offset(fmodel.offset);
      default: frame_write_offset(fmodel.offset + 64'd2_500);
    endcase
    chk.note($sformatf(
             "frame %0d: %s in the middle",
             f,
             f < 4 ? "host step" : (f == 4 ? "load" : (f == 5 ? "zero step" :
                       (f == 6 ? "rewrite of the offset in force" : "offset step")))
             ));
    clk_rst.before_edge(done + 60);
    frame_check_dg("after mid-frame step");
    frame_clear_dg_status();
    at = tb_if.cycle + 30;
    dgs.delete();
    done = frame_send(at, 4'd0, dgs, 10, 1'b1, fpu);
    clk_rst.before_edge(at + 60);
    frame_check_rx("after mid-frame step");
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 60;
  end
  frame_finish();
endtask

// Random frame traffic with random byte slots
task automatic frame_random();
  odc_fpu fpu;
  longint unsigned at;
  int frames;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 400;
  frame_setup();
  fpu = new(42, 1'b1);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, $urandom_range(30000));
  frame_write_delay($urandom_range(100000));
  at = tb_if.cycle + 60;

  for (int f = 0; f < frames; f++) begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    int n_dg;
    int pos;
    logic [3:0] code;
    ts_t comp;
    bit ok;
    bit abort;
    bit wrote_offset;
    longint unsigned frame_sof_of_this;

    code = 4'($urandom);
    comp = frame_predict_comp(at, code);
    fpu.min_gap = ($urandom_range(3) == 0) ? 1 : 42;
    fpu.max_gap = fpu.min_gap + $urandom_range(20);
    n_dg = $urandom_range(4, 1);
    pos = 2;
    wrote_offset = 1'b0;
    for (int d = 0; d < n_dg; d++) begin
      int kind;
      kind = $urandom_range(9);
      case (kind)
        0, 1:
        dgs.push_back(frame_dg_read(
                      REG_SYSTIME_LO + 12'($urandom_range(3)), $urandom_range(5, 1), pos));
        2:
        dgs.push_back(frame_dg_write(
                      REG_SYSTIME_LO,
                      comp[71:8] + 64'($urandom_range(
                          4000
                      )) - 64'd2000,
                      ($urandom_range(
                          1
                      )) ? 8 : 4,
                      pos,
                      1'($urandom)
                      ));
        3: dgs.push_back(frame_dg_write(REG_DELAY, 64'($urandom_range(60000)), 4, pos));
        4: begin
          if ($urandom_range(3) == 0) begin
            dgs.push_back(frame_dg_write(REG_OFFSET_LO, 64'($urandom_range(200000)), 8, pos));
            wrote_offset = 1'b1;
          end else begin
            dgs.push_back(frame_dg_read(REG_OFFSET_LO, 8, pos));
          end
        end
        5: dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, pos, 1'($urandom)));
        6: begin
          logic [11:0] addr;
          addr = ($urandom_range(1)) ? 12'h004 : 12'($urandom_range(12'h0FF, 12'h028));
          if (addr >= REG_SYSTIME_LO && addr < REG_SYSTIME_LO + 8) addr = 12'h02A;
          if (addr >= REG_DELAY && addr < REG_DELAY + 4) addr = REG_TIME_DIFF;
          if (addr >= REG_OFFSET_LO && addr < REG_OFFSET_LO + 8) addr = REG_DG_IGNORED;
          dgs.push_back(frame_dg_write(addr, 64'($urandom), 1, pos));
        end
        default: begin
          logic [11:0] addr;
          addr = 12'($urandom_range(12'h13F, 12'h040));
          if (addr < REG_DELAY) addr = REG_DELAY;
          dgs.push_back(frame_dg_read(addr, $urandom_range(8, 1), pos));
        end
      endcase
      pos += dgs[$].len + $urandom_range(3);
    end

    ok = $urandom_range(5) != 0;
    abort = $urandom_range(9) == 0;
    frame_sof_of_this = at;
    if (abort) begin
      odc_slot_t slots[$];
      frame_put_sof(0, at, code);
      fpu.build(dgs, pos + 4, ok, slots);
      void'(slots.pop_back());
      foreach (slots[i]) frame_put_slot(at + longint'(slots[i].at), slots[i]);
      done = at + longint'(slots.size() != 0 ? slots[$].at : 0);
      at   = done + 50 + $urandom_range(300);
      if (at < done + 3100) at = done + 3100;
    end else begin
      done = frame_send(at, code, dgs, pos + 4, ok, fpu);
      at   = done + 43 + $urandom_range(200);
      if (wrote_offset) at = done + SEQ_BUDGET + 60;
    end
    // Returns on the downstream ports, before the frame end when an offset
    // step may follow it, so no start of frame meets the step
    for (int k = 1; k < NUM_PORTS; k++) begin
      int latest;
      latest = wrote_offset ? int'(done - frame_sof_of_this) - 1 : 3000;
      if (latest < 1) latest = 1;
      if ($urandom_range(3) != 0) begin
        frame_return(k, frame_sof_of_this, $urandom_range(latest, 1), 4'($urandom));
      end
    end

    // Keep the next frame behind every return of this one
    begin
      longint unsigned last;
      last = frame_last_scheduled();
      if (at <= last + 2) at = last + 2 + $urandom_range(40);
    end
    if (f % 10 == 9) chk.note($sformatf("%0d frames queued", f + 1));

    // Now and then check registers between frames
    if ($urandom_range(4) == 0) begin
      clk_rst.before_edge(done + 2);
      while (tb_if.cycle + 80 > at) at += 20;
      case ($urandom_range(
          3
      ))
        0: frame_check_dg("random", 1'b0);
        1: frame_check_rx("random", 1'b0);
        default: frame_check_reg("random DELAY", REG_DELAY, 1'b0);
      endcase
      if (at < tb_if.cycle + 50) at = tb_if.cycle + 50 + $urandom_range(50);
    end
  end
  clk_rst.before_edge(frame_last_scheduled() + 100);
  frame_check_dg("random end", 1'b0);
  frame_check_rx("random end", 1'b0);
  chk.note($sformatf("%0d register reads left open by the model", frame_regs_open));
  frame_finish();
endtask

// System time of the node at a true time, between the edges of its oscillator
function automatic real frame_node_time(odc_osc osc, real t_true, longint unsigned hint);
  longint unsigned n;
  real r_now;
  real r_prev;
  logic [95:0] value;
  real ns;
  n = osc.edge_at_or_after(t_true, hint);
  r_now = osc.edge_time(n);
  r_prev = osc.edge_time(n - 1);
  value = ftime.at(n);
  ns = real'(value[95:32]) + real'(value[31:0]) / 4294967296.0;
  return ns - (r_now - t_true) / (r_now - r_prev) * 1.875;
endfunction

// Master measuring the line through port 1, then writing the delay and a reference time
task automatic frame_master();
  odc_fpu          fpu;
  odc_osc          osc;
  odc_phy          phy              [MAX_PORTS];
  odc_cable        upstream;
  odc_cable        downstream;
  odc_master       master;
  longint unsigned at;
  real             ppm;
  real             master_offset_ns;
  real             slave_turn_ns;
  real             fwd_true_ns;
  real             ret_true_ns;
  frame_setup();
  fpu = new(42, 1'b0);
  ppm = real'($urandom_range(200)) - 100.0;
  osc = new(ppm, 0.02, 0.5, 512);
  osc.restart(longint'(frame_reset_edge), 0.0);
  foreach (phy[k]) phy[k] = new(osc, SOF_LATENCY);
  upstream = new();
  downstream = new();
  master = new();
  master_offset_ns = 1234.5;
  slave_turn_ns = 640.0;
  fwd_true_ns = 280.0;
  ret_true_ns = 310.0;
  master.fwd_ns[1] = fwd_true_ns;
  master.ret_ns[1] = ret_true_ns;
  if (NUM_PORTS > 1) frame_write_fwd(1, master.delay_reg(fwd_true_ns));
  chk.note($sformatf("node oscillator at %0.1f ppm", ppm));
  at = tb_if.cycle + 100;

  for (int round = 0; round < 4; round++) begin
    odc_datagram_t dgs[$];
    odc_conv_event_t ev0;
    odc_conv_event_t ev1;
    longint unsigned done;
    real t_send;
    real round_trip;
    real loop_ns;
    real delay_ns;
    logic [31:0] loop_reg;
    longint unsigned path_edge;

    upstream.set_length(4.0 + real'($urandom_range(2600)) / 100.0);
    downstream.set_length(1.0 + real'($urandom_range(5000)) / 100.0);

    // Measurement frame: arm by datagram, port 1 sees the frame come back
    t_send = osc.edge_time(longint'(at)) - upstream.delay_ns - real'($urandom_range(1000)) / 1000.0;
    ev0 = phy[0].convert(upstream.arrive(t_send));
    ev1 = phy[1].convert(
        upstream.arrive(t_send) + fwd_true_ns + downstream.arrive(0.0) * 2.0 + slave_turn_ns);
    round_trip = 2.0 * upstream.delay_ns + fwd_true_ns + 2.0 * downstream.delay_ns +
                 slave_turn_ns + ret_true_ns;
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 34));
    if (NUM_PORTS > 1) frame_put_sof(1, ev1.edge_num, ev1.code);
    done = frame_send(ev0.edge_num, ev0.code, dgs, 64, 1'b1, fpu);
    clk_rst.before_edge(done + 100);
    frame_check_rx("master measurement");

    // Derive the delay the way a master does
    if (NUM_PORTS > 1 && LOOP_DIFF_EN) begin
      frame_apb_read(REG_LOOP1, loop_reg, path_edge);
      loop_ns  = master.loop_ns(loop_reg);
      delay_ns = master.upstream_delay(round_trip, loop_ns, 1);

      // The end slave turns the frame round in slave_turn_ns and has no loop of its own
      begin
        real segment_ns;
        segment_ns = master.segment_delay(loop_ns, 0.0, slave_turn_ns / 2.0, slave_turn_ns / 2.0);
        chk.note($sformatf(
                 "round %0d: downstream cable %0.3f ns, master computes %0.3f ns",
                 round,
                 downstream.delay_ns,
                 segment_ns
                 ));
        chk.check(
            segment_ns > downstream.delay_ns - 0.25 && segment_ns < downstream.delay_ns + 0.25,
            $sformatf(
            "downstream delay %0.3f ns within 0.25 ns of the cable %0.3f ns",
            segment_ns,
            downstream.delay_ns
            ));
      end
    end else begin
      // Without a loop difference the master takes the cable from its own round trip
      delay_ns = upstream.delay_ns;
    end
    chk.note(
        $sformatf(
        "round %0d: cable %0.3f ns, master computes %0.3f ns", round, upstream.delay_ns, delay_ns));
    chk.check(delay_ns > upstream.delay_ns - 0.25 && delay_ns < upstream.delay_ns + 0.25, $sformatf(
              "delay %0.3f ns within 0.25 ns of the cable %0.3f ns", delay_ns, upstream.delay_ns));

    // Write the delay by datagram; it commits at the good frame end
    at = tb_if.cycle + 100;
    dgs.delete();
    dgs.push_back(frame_dg_write(REG_DELAY, 64'(master.delay_reg(delay_ns)), 4, 20));
    done = frame_send(at, 4'($urandom), dgs, 40, 1'b1, fpu);
    clk_rst.before_edge(done + 60);

    // Reference frame: the master writes its own time at the frame's departure
    at = tb_if.cycle + 100;
    begin
      real t_ref;
      real node_ns;
      real diff_ns;
      real seen_ns;
      logic [31:0] seen;
      longint unsigned ref_ns;
      t_send = osc.edge_time(longint'(at)) - upstream.delay_ns -
          real'($urandom_range(1000)) / 1000.0;
      ev0 = phy[0].convert(upstream.arrive(t_send));
      t_ref = t_send + master_offset_ns;
      ref_ns = longint'($floor(t_ref));
      node_ns = frame_node_time(osc, t_send, at - 10);
      diff_ns = node_ns - t_ref;
      dgs.delete();
      dgs.push_back(frame_dg_write(REG_SYSTIME_LO, 64'(ref_ns), 8, 20));
      done = frame_send(ev0.edge_num, ev0.code, dgs, 40, 1'b1, fpu);
      clk_rst.before_edge(done + 80);
      frame_check_dg("master reference");
      frame_apb_read(REG_TIME_DIFF, seen, path_edge);
      seen_ns = real'($signed(seen)) / 256.0;
      chk.note(
          $sformatf(
          "round %0d: node ahead by %0.3f ns, difference reads %0.3f ns", round, diff_ns, seen_ns));
      chk.check(seen_ns > diff_ns - 0.75 && seen_ns < diff_ns + 0.75, $sformatf(
                "time difference %0.3f ns within 0.75 ns of the true %0.3f ns", seen_ns, diff_ns));
    end
    at = tb_if.cycle + 200;
    osc.forget_before(longint'(tb_if.cycle) - 100);
  end
  frame_finish();
endtask

// Reset in the middle of a frame, then traffic from the first clock after it
task automatic frame_reset_mid();
  odc_fpu fpu;
  longint unsigned at;
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 3000));
  at = tb_if.cycle + 60;
  for (int round = 0; round < 4; round++) begin
    odc_datagram_t dgs[$];
    odc_slot_t slots[$];
    longint unsigned done;
    longint unsigned reset_edge;
    longint unsigned release_edge;
    int hold;

    // Frame with staged writes, a reference write and dense reads around the reset
    frame_write_delay(32'h0000_2000 + 32'(round));
    at = tb_if.cycle + 40;
    dgs.push_back(frame_dg_write(REG_DELAY, 64'h0000_9999, 4, 2));
    dgs.push_back(frame_dg_write(REG_OFFSET_LO, 64'h0000_0000_0000_4444, 8, 6));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, 64'h0000_0000_0000_1234, 8, 14));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 22));
    fpu.build(dgs, 30, 1'b1, slots);
    frame_put_sof(0, at, 4'($urandom));
    foreach (slots[i]) frame_put_slot(at + longint'(slots[i].at), slots[i]);
    if (NUM_PORTS > 1) frame_return(1, at, 100, 4'($urandom));
    done = at + longint'(slots[$].at);

    // Dense reads of system time, the reset lands among them
    reset_edge = at + longint'(fpu.byte_clock(24)) + 2;
    for (int i = 0; i < 8; i++) begin
      odc_slot_t rd;
      rd = '{
          at: 0,
          frame_end: 1'b0,
          ok: 1'b0,
          addr: REG_SYSTIME_LO + 12'(i),
          rd: 1'b1,
          wr: 1'b0,
          wdata: 8'h00
      };
      frame_put_slot(reset_edge - 4 + longint'(i), rd);
    end
    hold = 1 + round;
    release_edge = reset_edge + longint'(hold);

    // Inputs in reset: a start of frame, a byte and a port return
    frame_put_sof(0, reset_edge + longint'(hold) - 1, 4'd3);
    if (NUM_PORTS > 1) frame_put_sof(1, reset_edge, 4'd1);

    frame_reset_from = reset_edge;
    frame_reset_to   = release_edge - 1;
    clk_rst.before_edge(reset_edge);
    tb_if.rst_n = 1'b0;
    chk.note($sformatf("round %0d: reset for %0d clocks from edge %0d", round, hold, reset_edge));
    clk_rst.before_edge(release_edge);
    tb_if.rst_n = 1'b1;
    fmodel.reset();
    fmodel.id_value = frame_id_value();
    fmodel.id_known = 1'b1;
    ftime.anchor(release_edge, '0);
    foreach (fstim[e]) if (e >= release_edge && e < done + 2) fstim.delete(e);

    // Traffic from the first clock after reset: a port return before any
    // port-0 start of frame, then a frame that opens in the first clock
    if (round % 2 == 0) begin
      if (NUM_PORTS > 1) frame_put_sof(1, release_edge, 4'd2);
      frame_put_slot(release_edge,
                     '{
                         at: 0,
                         frame_end: 1'b0,
                         ok: 1'b0,
                         addr: REG_SYSTIME_LO,
                         rd: 1'b1,
                         wr: 1'b0,
                         wdata: 8'h0
                     });
      frame_put_slot(release_edge + 1,
                     '{
                         at: 0,
                         frame_end: 1'b0,
                         ok: 1'b0,
                         addr: REG_DELAY,
                         rd: 1'b1,
                         wr: 1'b1,
                         wdata: 8'h5
                     });
      at = release_edge + 60;
    end else begin
      // Keep the DELAY write out of the clocks after the start of frame in
      // which the frame may or may not take it
      at = round == 1 ? release_edge + 1 : release_edge;
    end
    dgs.delete();
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 1));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 10));
    if (NUM_PORTS > 1) frame_return(1, at, 700, 4'($urandom));
    done = frame_send(at, 4'($urandom), dgs, 20, 1'b1, fpu);

    // An APB write in the first clock after reset
    if (round % 2 == 1) begin
      longint unsigned path_edge;
      frame_apb_write(round == 1 ? REG_DELAY : REG_FWD1, 32'h0000_0777, path_edge);
      chk.check_eq("APB setup in the first clock after reset", apb.last.setup_edge, release_edge);
      if (round == 1) fmodel.host_write_delay(path_edge, 32'h0000_0777);
      else fmodel.host_write_fwd(path_edge, 1, 32'h0000_0777);
    end
    clk_rst.before_edge(done + 80);
    at = tb_if.cycle + 20;
    dgs.delete();
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    clk_rst.before_edge(done + 60);
    frame_check_dg("after reset");
    frame_check_rx("after reset");
    frame_check_reg("FWD1 after reset", REG_FWD1);
    at = tb_if.cycle + 40;
  end
  frame_finish();
endtask

// Reads of other registers come from a group snapshot
task automatic frame_snapshot();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  frame_write_delay(32'h1111_2222);
  at = tb_if.cycle + 60;
  for (int round = 0; round < 3; round++) begin
    odc_datagram_t dgs[$];
    logic [31:0] new_delay;
    new_delay = $urandom;
    dgs.push_back(frame_dg_read(REG_DELAY, 2, 2));
    dgs.push_back(frame_dg_read(REG_DELAY + 12'd2, 6, 12));
    dgs.push_back(frame_dg_read(REG_OFFSET_LO, 1, 20));
    dgs.push_back(frame_dg_read(REG_DELAY, 4, 22));
    dgs.push_back(frame_dg_read(12'h12C, 4, 30));
    dgs.push_back(frame_dg_read(12'h0F0, 4, 36));
    dgs.push_back(frame_dg_read(REG_ID, 8, 40));
    done = frame_send(at, 4'($urandom), dgs, 50, 1'b1, fpu);
    // Change DELAY between the two halves of the first group read
    clk_rst.before_edge(at + longint'(fpu.byte_clock(6)));
    frame_write_delay(new_delay);
    chk.note($sformatf("round %0d: DELAY changed mid-frame to 0x%08h", round, new_delay));
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 60;
  end
  // The next frame starts without a snapshot
  begin
    odc_datagram_t dgs[$];
    dgs.push_back(frame_dg_read(REG_TIME_DIFF, 4, 2));
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
  end
  frame_finish();
  chk.check(frame_reads_skipped == 0, "every snapshot byte predicted");
endtask

// Datagram reads of SYSTIME_FRAC return the fraction of the clock in which
// the group is on the register path, two clocks after the strobe
task automatic frame_frac_read();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b1);
  at  = tb_if.cycle + 60;
  for (int f = 0; f < 8; f++) begin
    odc_datagram_t dgs[$];
    fpu.min_gap = (f % 2 == 0) ? 1 : 42;
    fpu.max_gap = fpu.min_gap + 5;
    dgs.push_back(frame_dg_read(REG_SYSTIME_FRAC + 12'(f % 4), 8 - (f % 4), 0));
    dgs.push_back(frame_dg_read(REG_DELAY, 1, 0));
    dgs.push_back(frame_dg_read(REG_SYSTIME_FRAC + 12'd3, 1, 0));
    done = frame_send(at, 4'($urandom), dgs, 0, 1'b1, fpu);
    chk.note($sformatf("frame %0d reads SYSTIME_FRAC", f));
    at = done + 60;
  end
  frame_finish();
endtask

// Host arm reaching the unit around the clock of a port-0 start of frame
task automatic frame_host_arm_timing();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 100));
  at = tb_if.cycle + 60;
  for (int d = -3; d <= 2; d++) begin
    odc_datagram_t dgs[$];
    longint unsigned next_at;
    longint unsigned path_edge;

    // Frame A returns after 300 clocks, frame B after 900, so LOOP1 tells them apart
    if (NUM_PORTS > 1) frame_return(1, at, 300, 4'd0);
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    next_at = at + 3000;
    if (NUM_PORTS > 1) frame_return(1, next_at, 900, 4'd0);
    void'(frame_send(next_at, 4'($urandom), dgs, 10, 1'b1, fpu));

    // The write is on the register path in the clock that ends at edge at + d
    clk_rst.before_edge(at + longint'(d) - 1);
    if (d <= -1) fmodel.host_arm(at + longint'(d));
    frame_apb_write(REG_RX_ARM, 32'h0, path_edge);
    chk.check(
        path_edge == at + longint'(d), $sformatf(
        "host arm path clock for offset %0d: edge %0d, wanted %0d", d, path_edge, at + longint'(d)
        ));
    if (d >= 0) fmodel.host_arm(path_edge);
    chk.note($sformatf("host arm on the path %0d clocks from the start of frame", d));

    // A third frame closes the measurement
    at   = next_at + 3000;
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    clk_rst.before_edge(at + 60);
    frame_check_rx("host arm timing");
    clk_rst.before_edge(done + 60);
    at   = tb_if.cycle + 3000;
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    clk_rst.before_edge(done + 60);
    frame_check_rx("host arm timing, next frame");
    at = tb_if.cycle + 60;
  end
  frame_finish();
endtask

// Host and datagram arms meeting around the clock of the datagram arm
task automatic frame_arm_meet();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 500));
  at = tb_if.cycle + 60;
  for (int r = -2; r <= 3; r++) begin
    odc_datagram_t dgs[$];
    longint unsigned arm_edge;
    longint unsigned setup_edge;
    longint unsigned next_at;
    longint unsigned path_edge;
    longint unsigned done_expected;

    // Frame 1 carries the datagram arm, frame 2 may take a pending host arm
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 30));
    if (NUM_PORTS > 1) frame_return(1, at, 300, 4'd3);
    done = frame_send(at, 4'($urandom), dgs, 40, 1'b1, fpu);
    arm_edge = at + longint'(fpu.byte_clock(30));
    next_at = at + 4000;
    dgs.delete();
    if (NUM_PORTS > 1) frame_return(1, next_at, 500 + r, 4'd9);
    void'(frame_send(next_at, 4'($urandom), dgs, 10, 1'b1, fpu));

    // Host write of RX_ARM with its setup phase sampled at the arm edge plus r
    setup_edge = arm_edge + longint'(r);
    clk_rst.before_edge(setup_edge);
    if (r <= 0) fmodel.host_arm(setup_edge + 1);
    frame_apb_write(REG_RX_ARM, 32'h1, path_edge);
    if (r >= 1) fmodel.host_arm(path_edge);
    done_expected = setup_edge + 2;
    if (r == 1) done_expected = setup_edge + 3;
    chk.check(apb.last.setup_edge == setup_edge && apb.last.done_edge == done_expected, $sformatf(
              "host arm with setup at arm edge plus %0d: setup %0d done %0d, expected %0d and %0d",
              r,
              apb.last.setup_edge,
              apb.last.done_edge,
              setup_edge,
              done_expected
              ));
    chk.note($sformatf("host arm with setup at the datagram arm edge plus %0d", r));

    // Check after frame 2 and after the frame that closes its measurement
    clk_rst.before_edge(next_at + 1000);
    frame_check_rx("arm meeting, frame 2");
    at = next_at + 4000;
    dgs.delete();
    done = frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu);
    clk_rst.before_edge(at + 60);
    frame_check_rx("arm meeting, closed");
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 100;
  end
  frame_finish();
endtask

// A further datagram arm of an armed frame whose byte comes one or two clocks
// before an aborting port-0 start of frame: the arm reaches the latches after
// that start of frame, or in its clock, and belongs to the new frame. The
// previous measurement still converts port 1, so the arm is lost.
task automatic frame_arm_abort(bit same_clock);
  odc_fpu fpu;
  longint unsigned at;
  for (int round = 0; round < 2; round++) begin
    odc_datagram_t dgs[$];
    longint unsigned arm_byte;
    longint unsigned next_sof;
    if (round == 0) begin
      frame_setup();
      fpu = new(42, 1'b0);
      at = tb_if.cycle + 60;
    end
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 10));
    void'(frame_send(at, 4'($urandom), dgs, 12, 1'b1, fpu));
    arm_byte = at + longint'(fpu.byte_clock(10));
    next_sof = arm_byte + (same_clock ? 2 : 1);
    if (NUM_PORTS > 1) frame_return(1, arm_byte, -1 - round, 4'($urandom));
    frame_put_sof(0, next_sof, 4'($urandom));
    chk.note($sformatf("arm byte at edge %0d, port 1 back %0d clock(s) before it, start of frame at %0d",
                       arm_byte, round + 1, next_sof));
    clk_rst.before_edge(next_sof + 200);
    frame_check_rx("after the arm before an abort");
    frame_check_dg("after the arm before an abort");
    at = tb_if.cycle + 100;
    dgs.delete();
    void'(frame_send(at, 4'($urandom), dgs, 10, 1'b1, fpu));
    clk_rst.before_edge(at + 100);
    frame_check_rx("next frame");
    at = tb_if.cycle + 600;
  end
  frame_finish();
endtask

// Port captures at the edges of their rules
task automatic frame_port_edges();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  odc_datagram_t dgs[$];
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 256));
  at = tb_if.cycle + 60;

  // Returns before the first port-0 start of frame after reset are ignored
  for (int k = 1; k < NUM_PORTS; k++) frame_put_sof(k, at - 20 + longint'(k), 4'(k));

  // A return in the same clock as the port-0 start of frame is ignored
  for (int k = 1; k < NUM_PORTS; k++) frame_put_sof(k, at, 4'(k + 4));
  for (int k = 1; k < NUM_PORTS; k++) frame_return(k, at, 50 * k, 4'(k + 8));
  dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 4));
  dgs.push_back(frame_dg_write(REG_RX_ARM + 12'd2, 64'h1, 1, 8));
  done = frame_send(at, 4'd6, dgs, 20, 1'b1, fpu);
  at   = done + 200;
  dgs.delete();
  done = frame_send(at, 4'd7, dgs, 10, 1'b1, fpu);
  clk_rst.before_edge(at + 60);
  frame_check_rx("same-clock return");

  // A host arm written during a frame is cancelled by a datagram arm of that frame
  at = tb_if.cycle + 200;
  dgs.delete();
  dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 20));
  dgs.push_back(frame_dg_read(REG_RX_ARM, 1, 30));
  for (int k = 1; k < NUM_PORTS; k++) frame_return(k, at, 1200 + k, 4'(k));
  done = frame_send(at, 4'd1, dgs, 40, 1'b1, fpu);
  clk_rst.before_edge(at + 200);
  frame_host_arm();
  clk_rst.before_edge(done + 60);
  frame_check_reg("pending cancelled", REG_RX_ARM);
  at = tb_if.cycle + 200;
  dgs.delete();
  done = frame_send(at, 4'd2, dgs, 10, 1'b1, fpu);
  clk_rst.before_edge(done + 60);
  frame_check_rx("after the cancelled host arm");
  frame_finish();
endtask

// Ignored datagram writes: count, saturation and clear by the host
task automatic frame_ignored();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  odc_datagram_t dgs[$];
  longint unsigned path_edge;
  int bytes;
  frame_setup();
  fpu = new(42, 1'b1);
  fpu.min_gap = 1;
  fpu.max_gap = 1;
  at = tb_if.cycle + 60;

  // Writes the engine does not accept, one byte per clock
  dgs.push_back(frame_dg_write(REG_SYSTIME_FRAC, 64'h1122_3344_5566_7788, 8, 0));
  dgs.push_back(frame_dg_write(REG_TIME_DIFF, 64'h1234_5678, 4, 0));
  dgs.push_back(frame_dg_write(REG_ID, 64'h1, 4, 0));
  dgs.push_back(frame_dg_write(REG_RX_STATUS, 64'hFFFF_FFFF, 4, 0));
  dgs.push_back(frame_dg_write(REG_FWD1, 64'h0000_1000, 4, 0));
  dgs.push_back(frame_dg_write(12'h0F0, 64'h0, 2, 0));
  done = frame_send(at, 4'd1, dgs, 0, 1'b1, fpu);
  clk_rst.before_edge(done + 60);
  frame_check_dg("ignored writes");
  frame_check_reg("FWD1 not written by datagram", REG_FWD1);

  // Clear by a host write of any byte
  frame_apb_write(REG_DG_IGNORED, 32'h0, path_edge);
  fmodel.host_clear_dg_ignored(path_edge);
  frame_check_reg("ignored count cleared", REG_DG_IGNORED);

  // Saturation at 65,535
  if (!$value$plusargs("IGNORED_BYTES=%d", bytes)) bytes = 65540;
  at = tb_if.cycle + 60;
  dgs.delete();
  for (int i = 0; i < bytes / 64; i++) begin
    dgs.push_back(frame_dg_write(12'h200 + 12'(4 * (i % 8)), {$urandom, $urandom}, 4, 0));
    dgs.push_back(frame_dg_write(12'h300, {$urandom, $urandom}, 4, 0));
    dgs.push_back(frame_dg_write(12'h040, {$urandom, $urandom}, 4, 0));
    dgs.push_back(frame_dg_write(12'h060 + 12'(4 * (i % 12)), 64'h0, 4, 0));
    dgs.push_back(frame_dg_write(12'h400 + 12'(i % 1024), {$urandom, $urandom}, 8, 0));
    dgs.push_back(frame_dg_write(12'h104, 64'h0, 4, 0));
    dgs.push_back(frame_dg_write(12'h028, {$urandom, $urandom}, 8, 0));
    dgs.push_back(frame_dg_write(12'h000, {$urandom, $urandom}, 8, 0));
    dgs.push_back(frame_dg_write(12'h058, {$urandom, $urandom}, 8, 0));
    dgs.push_back(frame_dg_write(12'h130, {$urandom, $urandom}, 4, 0));
    dgs.push_back(frame_dg_write(12'h800 + 12'(i % 512), {$urandom, $urandom}, 8, 0));
  end
  chk.note($sformatf("sending %0d ignored bytes", bytes / 64 * 64));
  done = frame_send(at, 4'd2, dgs, 0, 1'b1, fpu);
  clk_rst.before_edge(done + 60);
  frame_check_dg("after saturation");
  frame_finish();
endtask

// Points the specification settles for frames: a system-time read between
// reads of one group, a further datagram arm against a pending host arm, an
// offset write with a reference write, and converter codes on the boundary
task automatic frame_open_points();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 700));
  frame_write_delay(32'h0000_1180);
  at = tb_if.cycle + 60;

  // A system-time read between two reads of the DELAY group keeps the snapshot
  begin
    odc_datagram_t dgs[$];
    dgs.push_back(frame_dg_read(REG_DELAY, 1, 0));
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 4, 3));
    dgs.push_back(frame_dg_read(REG_DELAY + 12'd1, 3, 8));
    dgs.push_back(frame_dg_read(REG_FWD1, 1, 12));
    dgs.push_back(frame_dg_read(REG_DELAY + 12'd2, 2, 14));
    done = frame_send(at, 4'd9, dgs, 30, 1'b1, fpu);
    chk.note("system-time read between reads of the DELAY group");
    clk_rst.before_edge(at + longint'(fpu.byte_clock(1)));
    frame_write_delay(32'h00AB_CDEF);
    clk_rst.before_edge(done + 60);
    frame_check_dg("snapshot across a system-time read");
    at = tb_if.cycle + 60;
  end

  // A further datagram arm of an armed frame leaves a pending host arm pending
  for (int round = 0; round < 2; round++) begin
    odc_datagram_t dgs[$];
    if (round == 1) begin
      frame_host_arm();
      chk.note("host arm pending before the first datagram arm of a frame");
    end
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 20));
    done = frame_send(at, 4'($urandom), dgs, 30, 1'b1, fpu);
    clk_rst.before_edge(at + longint'(fpu.byte_clock(2)) + 60);
    if (round == 0) begin
      frame_host_arm();
      chk.note("host arm between two datagram arms of one frame");
      clk_rst.clocks(8);
    end
    frame_check_reg("RX_ARM after the first datagram arm", REG_RX_ARM);
    clk_rst.before_edge(at + longint'(fpu.byte_clock(20)) + 30);
    frame_check_reg("RX_ARM after the further datagram arm", REG_RX_ARM);
    clk_rst.before_edge(done + 60);
    at = tb_if.cycle + 60;
    dgs.delete();
    for (int k = 1; k < NUM_PORTS; k++) frame_return(k, at, 200 * k, 4'($urandom));
    done = frame_send(at, 4'($urandom), dgs, 30, 1'b1, fpu);
    clk_rst.before_edge(done + 60);
    frame_check_rx($sformatf("next frame, round %0d", round));
    at = tb_if.cycle + 60;
  end

  // OFFSET and a reference write in one frame: the frame's own offset step
  // lands before the delivery clock and drops the difference with STALE. A
  // commit of the offset in force steps by zero, and the difference is used.
  for (int f = 0; f < 3; f++) begin
    odc_datagram_t dgs[$];
    ts_t comp;
    logic [3:0] code;
    logic [63:0] new_offset;
    code = 4'($urandom);
    comp = frame_predict_comp(at, code);
    new_offset = (f < 2) ? 64'(f + 1) * 64'd123_456 : fmodel.offset;
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'd40, f == 1 ? 4 : 8, 4));
    dgs.push_back(frame_dg_write(REG_OFFSET_LO, new_offset, 8, 14));
    done = frame_send(at, code, dgs, 30, 1'b1, fpu);
    chk.note($sformatf("offset write of %0d ns and %0d-byte reference write in one frame",
                       new_offset, f == 1 ? 4 : 8));
    clk_rst.before_edge(done + 80);
    frame_check_dg("offset with reference write");
    at = tb_if.cycle + 60;
  end

  // Converter codes on the interval boundaries: node time equals true time here
  begin
    odc_osc osc;
    odc_phy phy;
    odc_conv_event_t ev;
    logic [95:0] base;
    real t_true;
    longint unsigned edge_base;
    ts_t expected;
    osc = new(0.0);
    phy = new(osc, SOF_LATENCY);
    frame_write_delay(32'h0);
    for (int n = 0; n < 3; n++) begin
      odc_datagram_t dgs[$];
      longint unsigned path_edge;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] frac;
      edge_base = at - SOF_LATENCY - 1;
      base = ftime.at(edge_base);
      osc.restart(longint'(edge_base), real'(base[95:32]) + real'(base[31:0]) / 4294967296.0);
      case (n)
        0: t_true = osc.edge_time(longint'(edge_base));
        1: t_true = osc.edge_time(longint'(edge_base)) - 1.875 + 1.0 / 256.0;
        default: t_true = osc.edge_time(longint'(edge_base)) - 0.1171875;
      endcase
      ev = phy.convert(t_true);
      chk.check_eq($sformatf("converter edge of event %0d", n), ev.edge_num,
                   edge_base + SOF_LATENCY);
      chk.check_eq($sformatf("converter code of event %0d", n), ev.code,
                   n == 0 ? 4'd0 : (n == 1 ? 4'd15 : 4'd1));
      frame_host_arm();
      done = frame_send(longint'(ev.edge_num), ev.code, dgs, 10, 1'b1, fpu);
      clk_rst.before_edge(done + 60);
      // Middle of the code interval, from the true time and the interval position
      expected = ts_t'(longint'(t_true * 256.0)) + ts_t'(n == 1 ? 29 : 0) - ts_t'(HALF_STEP_TS) -
                 {fmodel.offset_in_force, 8'h00};
      frame_apb_read(REG_RX0_LO, lo, path_edge);
      frame_apb_read(REG_RX0_HI, hi, path_edge);
      frame_apb_read(REG_RX_FRAC, frac, path_edge);
      chk.check_eq($sformatf("RX0 of an event on a converter boundary (%0d)", n),
                   {hi, lo, frac[7:0]}, expected);
      frame_check_rx($sformatf("boundary event %0d", n));
      at = tb_if.cycle + 60;
    end
  end
  frame_finish();
endtask

// Error paths: the frame-processing unit breaks the byte-interface rules on
// purpose. The input-spacing assertions are off, because they flag the stimulus.
task automatic frame_errors();
  odc_fpu fpu;
  odc_fpu rogue;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  frame_spacing_asserts_off();
  fpu = new(42, 1'b0);
  rogue = new(1, 1'b0);
  rogue.error_mode = 1'b1;
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 900));
  frame_write_delay(32'h0000_0400);
  at = tb_if.cycle + 60;

  // NOT_READY: system-time bytes read before the frame has its compensated time
  begin
    odc_datagram_t dgs[$];
    odc_slot_t slots[$];
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 1, 0));
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO + 12'd1, 1, 0));
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO + 12'd2, 2, 3));
    rogue.lead = 1;
    rogue.end_gap = 200;
    rogue.build(dgs, 0, 1'b1, slots);
    frame_put_sof(0, at, 4'd3);
    foreach (slots[i]) frame_put_slot(at + longint'(slots[i].at), slots[i]);
    done = at + longint'(slots[$].at);
    chk.note("system-time bytes one and two clocks after the start of frame");
    clk_rst.before_edge(done + 60);
    frame_check_dg("early system-time read");
    frame_clear_dg_status();
    at = tb_if.cycle + 60;
  end

  // OVERRUN and NOT_READY: a port-0 start of frame during the previous frame
  // job opens a frame without a compensated time, which the latches ignore.
  // The receive latches assert the start-of-frame spacing, so that
  // assertion is off until both cases have passed.
`ifndef ODC_GATE_LEVEL
  $assertoff(0, dut.u_port_latch.a_sof0_spacing);
`endif
  begin
    odc_datagram_t dgs[$];
    ts_t comp;
    if (NUM_PORTS > 1) frame_return(1, at, 300, 4'd4);
    frame_put_sof(0, at, 4'd2);
    comp = frame_predict_comp(at, 4'd2);
    dgs.push_back(frame_dg_read(REG_SYSTIME_LO, 8, 2));
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8], 8, 12));
    dgs.push_back(frame_dg_write(REG_DELAY, 64'h0000_0500, 4, 22));
    done = frame_send(at + 2, 4'd5, dgs, 30, 1'b1, fpu);
    chk.note("second port-0 start of frame two clocks after the first");
    clk_rst.before_edge(done + 80);
    frame_check_dg("start of frame during the frame job");
    frame_check_rx("start of frame during the frame job");
    frame_clear_dg_status();
    at = tb_if.cycle + 60;
  end

  // OVERRUN again, with a host arm pending: the ignored start of frame does
  // not take it, the next accepted one does
  begin
    odc_datagram_t dgs[$];
    frame_put_sof(0, at, 4'd7);
    if (NUM_PORTS > 1) frame_return(1, at, 500, 4'd1);
    done = frame_send(at + 5, 4'd8, dgs, 30, 1'b1, fpu);
    clk_rst.before_edge(at + 1);
    frame_host_arm();
    chk.check_eq("host arm on the path between the two starts of frame",
                 apb.last.setup_edge + 1, at + 2);
    clk_rst.before_edge(done + 60);
    frame_check_rx("host arm across an ignored start of frame");
    at = tb_if.cycle + 60;
    for (int k = 1; k < NUM_PORTS; k++) frame_return(k, at, 150 * k, 4'($urandom));
    done = frame_send(at, 4'($urandom), dgs, 30, 1'b1, fpu);
    clk_rst.before_edge(done + 60);
    frame_check_rx("after the ignored start of frame");
    frame_clear_dg_status();
    at = tb_if.cycle + 60;
  end
`ifndef ODC_GATE_LEVEL
  $asserton(0, dut.u_port_latch.a_sof0_spacing);
`endif

  // Switch the spacing assertions off again, because Verilator applies
  // $asserton to every assertion whatever scope it is given
  frame_spacing_asserts_off();

  // ARM_LOST: a datagram arm one clock after the start of frame, while the
  // previous measurement still converts the ports that returned just before it
  if (NUM_PORTS > 1) begin
    odc_datagram_t dgs[$];
    odc_slot_t slots[$];
    longint unsigned next_at;
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
    done = frame_send(at, 4'($urandom), dgs, 30, 1'b1, fpu);
    next_at = done + 200;
    for (int k = 1; k < NUM_PORTS; k++) frame_return(k, next_at, -1, 4'($urandom));
    clk_rst.before_edge(done + 20);
    frame_host_arm();
    dgs.delete();
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 0));
    rogue.lead = 1;
    rogue.end_gap = 200;
    rogue.build(dgs, 0, 1'b1, slots);
    frame_put_sof(0, next_at, 4'($urandom));
    foreach (slots[i]) frame_put_slot(next_at + longint'(slots[i].at), slots[i]);
    done = next_at + longint'(slots[$].at);
    chk.note("datagram arm while the previous measurement converts");
    clk_rst.before_edge(next_at + 60);
    frame_check_reg("RX_ARM after the lost arm", REG_RX_ARM);
    clk_rst.before_edge(done + 60);
    frame_check_rx("lost datagram arm");
    at = tb_if.cycle + 60;
    dgs.delete();
    for (int k = 1; k < NUM_PORTS; k++) frame_return(k, at, 100 * k + 50, 4'($urandom));
    done = frame_send(at, 4'($urandom), dgs, 30, 1'b1, fpu);
    clk_rst.before_edge(done + 60);
    frame_check_rx("host arm after the lost datagram arm");
    frame_check_dg("lost datagram arm");
    at = tb_if.cycle + 60;
  end

  frame_finish();
endtask

// Byte strobes in the clock of the frame end: a reference byte, a DELAY byte
// and a group read, each the last byte of its frame, all with an OFFSET write
task automatic frame_end_byte();
  odc_fpu fpu;
  longint unsigned at;
  longint unsigned done;
  frame_setup();
  fpu = new(42, 1'b0);
  for (int k = 1; k < NUM_PORTS; k++) frame_write_fwd(k, 32'(k * 900));
  frame_write_delay(32'h0000_0400);
  at = tb_if.cycle + 60;
  for (int kind = 0; kind < 3; kind++) begin
    odc_datagram_t dgs[$];
    ts_t comp;
    logic [3:0] code;
    code = 4'($urandom);
    comp = frame_predict_comp(at, code);
    fpu.error_mode = 1'b1;
    fpu.end_gap = 0;
    dgs.push_back(frame_dg_write(REG_OFFSET_LO, 64'(kind + 1) * 64'd1000, 8, 2));
    case (kind)
      0: dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] + 64'd25, 4, 12));
      1: dgs.push_back(frame_dg_write(REG_DELAY, 64'h1A2B_3C01, 4, 12));
      default: begin
        dgs.push_back(frame_dg_write(REG_DELAY, 64'h4D5E_6F02, 4, 12));
        dgs.push_back(frame_dg_read(REG_FWD1, 1, 18));
      end
    endcase
    done = frame_send(at, code, dgs, 0, 1'b1, fpu);
    fpu.error_mode = 1'b0;
    chk.note($sformatf("byte strobe in the clock of the frame end, case %0d", kind));
    clk_rst.before_edge(done + 100);
    frame_check_dg("byte with the frame end");
    at = tb_if.cycle + 60;
  end
  frame_finish();
endtask

// Groups with one mapped and one unmapped word

// SYNC model of the host-side part, fed with the writes that the block takes
odc_sync_timeline        group_sync_time;
odc_sync_model           group_sync;

// Expected read bytes of the host-side part, by the edge that returns them
bit                      group_watch_on = 1'b0;
logic             [11:0] group_exp_addr        [longint unsigned];
longint unsigned         group_exp_path        [longint unsigned];
logic             [63:0] group_snap;
bit                      group_snap_known;
int unsigned             group_bytes_checked;

localparam logic [11:0] GROUP_FRAME_SIDE[4] = '{REG_SYSTIME_FRAC, REG_LOOP3, REG_FWD3, REG_LINK};
localparam logic [11:0] GROUP_HOST_SIDE[6] = '{
    REG_SYSTIME_FRAC,
    REG_TRIM,
    REG_FREQ_ALARM,
    REG_FWD3,
    REG_SYNC_STATUS,
    REG_LATCH_FRAC
};
localparam logic [31:0] GROUP_HOST_TRIM = 32'hFFFE_94B7;
localparam logic [31:0] GROUP_FREQ_ALARM = 32'h0012_3457;
localparam logic [31:0] GROUP_FWD3 = 32'h0001_2345;

// Return the group bases whose two words are not both mapped or both unmapped
function automatic void frame_group_partial(output logic [11:0] bases[$]);
  bases.delete();
  for (int g = 0; g < 512; g++) begin
    if (hmodel.mapped(12'(8 * g)) != hmodel.mapped(12'(8 * g + 4))) bases.push_back(12'(8 * g));
  end
endfunction

// Mapped and unmapped word of a partly mapped group
function automatic void frame_group_words(logic [11:0] base, output logic [11:0] mapped_word,
                                          output logic [11:0] unmapped_word);
  mapped_word   = hmodel.mapped(base) ? base : base + 12'h4;
  unmapped_word = hmodel.mapped(base) ? base + 12'h4 : base;
endfunction

// Datagram reads of one group: unmapped then mapped word, mapped then
// unmapped, and the upper half of the unmapped word before the whole group
function automatic void frame_group_orders(logic [11:0] base, int order, output logic [11:0] first,
                                           output int first_len, output logic [11:0] second,
                                           output int second_len);
  logic [11:0] mapped_word;
  logic [11:0] unmapped_word;
  frame_group_words(base, mapped_word, unmapped_word);
  case (order)
    0: begin
      first = unmapped_word;
      first_len = 4;
      second = mapped_word;
      second_len = 4;
    end
    1: begin
      first = mapped_word;
      first_len = 4;
      second = unmapped_word;
      second_len = 4;
    end
    default: begin
      first = unmapped_word + 12'h2;
      first_len = 2;
      second = base;
      second_len = 8;
    end
  endcase
endfunction

// Frame side: the frame model predicts SYSTIME_FRAC, LOOP3, FWD3 and LINK
task automatic frame_group_frame_side();
  odc_fpu fpu;
  odc_fpu fast;
  odc_datagram_t dgs[$];
  longint unsigned at;
  longint unsigned done;
  int unsigned checked_before;
  int unsigned bytes_sent;
  frame_setup();
  fpu = new(42, 1'b0);
  fast = new(42, 1'b1);
  fast.min_gap = 1;
  fast.max_gap = 3;

  // Measure the loops once, so LOOP3 holds a difference
  frame_write_fwd(3, GROUP_FWD3);
  at = tb_if.cycle + 200;
  dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
  for (int k = 1; k < NUM_PORTS; k++) frame_return(k, at, 300 + 200 * k, 4'($urandom));
  done = frame_send(at, 4'($urandom), dgs, 30, 1'b1, fpu);
  clk_rst.before_edge(done + 60);
  frame_check_rx("loop measurement");
  if (NUM_PORTS > 3 && LOOP_DIFF_EN) begin
    chk.note($sformatf("model: LOOP3 0x%08h FWD3 0x%08h", fmodel.loopk[3], fmodel.fwd[3]));
    chk.check(fmodel.loopk[3] != 0, $sformatf("LOOP3 holds 0x%08h", fmodel.loopk[3]));
    chk.check(fmodel.fwd[3] != 0, $sformatf("FWD3 holds 0x%08h", fmodel.fwd[3]));
  end else begin
    chk.note("LOOP3 and FWD3 are not built and read as zero");
  end

  // Read each group in three orders, one frame each
  checked_before = frame_reads_checked;
  bytes_sent = 0;
  foreach (GROUP_FRAME_SIDE[i]) begin
    for (int order = 0; order < 3; order++) begin
      logic [11:0] first;
      logic [11:0] second;
      int first_len;
      int second_len;
      frame_group_orders({GROUP_FRAME_SIDE[i][11:3], 3'b000}, order, first, first_len, second,
                         second_len);
      chk.note($sformatf(
               "frame side: read 0x%03h (%0d bytes), then 0x%03h (%0d bytes)",
               first,
               first_len,
               second,
               second_len
               ));
      dgs.delete();
      dgs.push_back(frame_dg_read(first, first_len, 2));
      dgs.push_back(frame_dg_read(second, second_len, 2 + first_len));
      at   = tb_if.cycle + 60;
      done = frame_send(at, 4'($urandom), dgs, 14, 1'b1, order == 2 ? fast : fpu);
      bytes_sent += first_len + second_len;
      clk_rst.before_edge(done + 60);
    end
  end
  frame_finish();
  chk.check(frame_reads_skipped == 0, "every frame-side read byte predicted by the model");
  chk.check_eq("frame-side group bytes checked", frame_reads_checked - checked_before, bytes_sent);
endtask

// Expected group that a datagram read places on the register path in clock path
function automatic logic [63:0] frame_group_expected(logic [11:3] group, longint unsigned path,
                                                     output bit known);
  logic [95:0] now;
  logic [63:0] value;
  logic [11:0] base;
  base  = {group, 3'b000};
  now   = hmodel.time_base.at(path);
  known = hmodel.time_base.known(path);

  // A datagram reads the fraction of its own clock, not the host's stored one
  if (base == REG_SYSTIME_FRAC) return {32'h0, now[31:0]};
  if (base == {REG_SYNC_STATUS[11:3], 3'b000}) begin
    group_sync.advance(path - 1);
    known = group_sync.status_care() == '1;
    return {32'h0, group_sync.status_value()};
  end
  value = hmodel.peek_group(group, path);
  if (hmodel.latch.word_care(base, path) != '1 || hmodel.latch.word_care(base + 12'h4, path) != '1)
    known = 1'b0;
  return value;
endfunction

// Compare the read byte of an edge with the snapshot the model holds
function automatic void frame_group_observe(longint unsigned at_edge);
  logic [11:0] addr;
  logic [ 7:0] expected;
  if (!group_exp_addr.exists(at_edge)) begin
    chk.check(tb_if.dg_rvalid === 1'b0, $sformatf("no read data at edge %0d", at_edge));
    return;
  end
  addr = group_exp_addr[at_edge];
  if (group_exp_path[at_edge] != 0)
    group_snap = frame_group_expected(addr[11:3], group_exp_path[at_edge], group_snap_known);
  expected = group_snap[8*addr[2:0]+:8];
  chk.check(group_snap_known, $sformatf(
            "byte 0x%03h at edge %0d: model has a settled value", addr, at_edge));
  chk.check(tb_if.dg_rvalid === 1'b1 && tb_if.dg_rdata === expected, $sformatf(
            "read byte 0x%03h at edge %0d: rvalid %b data 0x%02h, expected 0x%02h",
            addr,
            at_edge,
            tb_if.dg_rvalid,
            tb_if.dg_rdata,
            expected
            ));
  group_bytes_checked++;
  group_exp_addr.delete(at_edge);
  group_exp_path.delete(at_edge);
endfunction

always @(negedge clk) begin
  if (group_watch_on) frame_group_observe(tb_if.cycle + 1);
end

// One frame of datagram read strobes, gap clocks apart, within the spacing rules
task automatic frame_group_host_frame(logic [11:0] addrs[$], int gap);
  longint unsigned edge_num;
  clk_rst.drive_point();
  tb_if.sof_valid = 4'b0001;
  tb_if.sof_phase[0] = 5'($urandom_range(0, 15));
  hmodel.dg_start_of_frame(tb_if.cycle + 1);
  clk_rst.clocks(1);
  tb_if.sof_valid = '0;
  clk_rst.clocks(SEQ_BUDGET + 8);
  foreach (addrs[i]) begin
    edge_num = tb_if.cycle + 1;
    tb_if.dg_valid = 1'b1;
    tb_if.dg_read = 1'b1;
    tb_if.dg_write = 1'b0;
    tb_if.dg_addr = addrs[i];
    group_exp_addr[edge_num+DG_RD_LATENCY] = addrs[i];
    group_exp_path[edge_num+DG_RD_LATENCY] = hmodel.dg_read_strobe(addrs[i], edge_num);
    clk_rst.clocks(1);
    tb_if.dg_valid = 1'b0;
    tb_if.dg_read  = 1'b0;
    if (gap > 1) clk_rst.clocks(gap - 1);
  end
  clk_rst.clocks(42);
  tb_if.dg_frame_end = 1'b1;
  tb_if.dg_frame_ok  = 1'b1;
  hmodel.dg_frame_end(1'b1, tb_if.cycle + 1);
  clk_rst.clocks(1);
  tb_if.dg_frame_end = 1'b0;
  tb_if.dg_frame_ok  = 1'b0;
  clk_rst.clocks(SEQ_BUDGET + 8);
endtask

// SYNC register write, told to the block, the host model and the SYNC model
task automatic frame_group_sync_write(logic [11:0] addr, logic [31:0] data);
  host_write(addr, data, 4'hF, "SYNC register");
  group_sync.write(addr, {data, data}, addr[2] ? 8'hF0 : 8'h0F, apb.last.done_edge - 1);
endtask

task automatic frame_group_sync_status(string what);
  logic [31:0] data;
  logic        err;
  apb.read(REG_SYNC_STATUS, data, err);
  group_sync.advance(apb.last.done_edge - 2);
  chk.check(err === 1'b0 && group_sync.status_care() == '1, $sformatf(
            "%s: SYNC_STATUS read without error and settled in the model", what));
  chk.check_eq($sformatf("%s: SYNC_STATUS", what), data, group_sync.status_value());
endtask

// Host side: the host, SYNC and LATCH models predict the other groups
task automatic frame_group_host_side();
  logic [95:0] t;
  longint unsigned reset_edge;
  longint unsigned limit;
  int unsigned bytes_sent;
  logic [31:0] trim_word;
  logic [31:0] alarm_word;
  logic [31:0] fwd_word;
  logic [31:0] frac_word;
  latch_begin();
  reset_edge = hmodel.time_base.ref_edge;
  group_sync_time = new();
  group_sync = new(FINE_EN, SYNC1_EN, group_sync_time);
  group_sync_time.anchor(reset_edge, '0);
  group_sync.reset(reset_edge);

  // Set CFG_ERR with a refused configuration and START_LATE with a start
  // time of zero, long past once the time has run for a microsecond
  chk.note("SYNC_STATUS: a refused configuration, then a late start");
  clk_rst.clocks(600);
  frame_group_sync_write(REG_SYNC0_CYCLE, 32'd1255);
  frame_group_sync_write(REG_SYNC0_WIDTH, 32'd1000);
  frame_group_sync_write(REG_SYNC_CTRL, 32'h1);
  clk_rst.clocks(SEQ_BUDGET + 8);
  frame_group_sync_write(REG_SYNC0_CYCLE, 32'd5000);
  frame_group_sync_write(REG_SYNC0_WIDTH, 32'd100);
  frame_group_sync_write(REG_SYNC_CTRL, 32'h1);
  clk_rst.clocks(SEQ_BUDGET + 8);
  frame_group_sync_status("after the refusals");
  chk.check(group_sync.status_value() != 0, "SYNC_STATUS holds a non-zero value");
  host_write(REG_IRQ_STATUS, 32'(1) << IRQ_SYNC_ERR, 4'hF, "clear IRQ_SYNC_ERR");

  // Give the RW registers values of their own
  host_write(REG_FREQ_ALARM, GROUP_FREQ_ALARM, 4'hF, "FREQ_ALARM");
  host_write(REG_HOST_TRIM, GROUP_HOST_TRIM, 4'hF, "HOST_TRIM");
  host_write(REG_FWD3, GROUP_FWD3, 4'hF, "FWD3");

  // Stamp one pulse on each LATCH input
  latch_arm(2'b11);
  t = latch_ahead(60);
  latch_pulse(0, t, 30);
  latch_pulse(1, t + {64'd17, $urandom}, 40);
  latch_wait_idle();
  host_read_only(REG_LATCH_FRAC, "LATCH_FRAC");

  // Wait for the first free-run move, which takes the trim to HOST_TRIM
  chk.note("wait for the free-run move to HOST_TRIM");
  limit = reset_edge + 40_000;
  do begin
    clk_rst.clocks(256);
    hmodel.settle(tb_if.cycle);
    void'(hmodel.time_base.at(tb_if.cycle));
  end while (hmodel.time_base.trim != int'(GROUP_HOST_TRIM) && tb_if.cycle < limit);
  clk_rst.clocks(16);
  host_read_only(REG_TRIM, "TRIM");
  host_read_time("time with the trim");
  host_read_only(REG_FREQ_ALARM, "FREQ_ALARM");
  host_read_only(REG_FWD3, "FWD3");

  // Check that each built register holds a non-zero value
  hmodel.settle(tb_if.cycle);
  trim_word  = hmodel.time_base.trim;
  alarm_word = hmodel.word_value(REG_FREQ_ALARM);
  fwd_word   = hmodel.word_value(REG_FWD3);
  frac_word  = hmodel.word_value(REG_LATCH_FRAC);
  chk.note($sformatf(
           "model: TRIM 0x%08h FREQ_ALARM 0x%08h FWD3 0x%08h SYNC_STATUS 0x%08h LATCH_FRAC 0x%08h",
           trim_word,
           alarm_word,
           fwd_word,
           group_sync.status_value(),
           frac_word
           ));
  chk.check_eq("TRIM at HOST_TRIM", trim_word, GROUP_HOST_TRIM);
  chk.check(alarm_word != 0, "FREQ_ALARM holds a non-zero value");
  if (NUM_PORTS > 3 && LOOP_DIFF_EN) chk.check(fwd_word != 0, "FWD3 holds a non-zero value");
  if (NUM_LATCH != 0) chk.check(frac_word != 0, "LATCH_FRAC holds a non-zero value");

  // Read each group in three orders, one frame each
  group_exp_addr.delete();
  group_exp_path.delete();
  group_bytes_checked = 0;
  bytes_sent = 0;
  group_watch_on = 1'b1;
  foreach (GROUP_HOST_SIDE[i]) begin
    for (int order = 0; order < 3; order++) begin
      logic [11:0] addrs[$];
      logic [11:0] first;
      logic [11:0] second;
      int first_len;
      int second_len;
      frame_group_orders({GROUP_HOST_SIDE[i][11:3], 3'b000}, order, first, first_len, second,
                         second_len);
      chk.note($sformatf(
               "host side: read 0x%03h (%0d bytes), then 0x%03h (%0d bytes)",
               first,
               first_len,
               second,
               second_len
               ));
      addrs.delete();
      for (int b = 0; b < first_len; b++) addrs.push_back(first + 12'(b));
      for (int b = 0; b < second_len; b++) addrs.push_back(second + 12'(b));
      bytes_sent += first_len + second_len;
      frame_group_host_frame(addrs, order == 0 ? 1 : (order == 1 ? 3 : 42));
    end
  end
  group_watch_on = 1'b0;
  chk.check_eq("host-side group bytes checked", group_bytes_checked, bytes_sent);
  chk.check(group_exp_addr.size() == 0, "every host-side read byte returned");

  // The registers still hold their values after the reads
  host_read_only(REG_TRIM, "TRIM after the frames");
  host_read_only(REG_FREQ_ALARM, "FREQ_ALARM after the frames");
  host_read_only(REG_FWD3, "FWD3 after the frames");
  host_read_only(REG_LATCH_FRAC, "LATCH_FRAC after the frames");
  frame_group_sync_status("after the frames");
  latch_finish();
endtask

// Datagram reads of every partly mapped group, unmapped word first and last
task automatic frame_group_unmapped();
  logic [11:0] bases[$];
  if (hmodel == null) host_model_new();
  frame_group_partial(bases);
  foreach (bases[i]) begin
    bit covered;
    covered = 1'b0;
    foreach (GROUP_FRAME_SIDE[j]) if (GROUP_FRAME_SIDE[j][11:3] == bases[i][11:3]) covered = 1'b1;
    foreach (GROUP_HOST_SIDE[j]) if (GROUP_HOST_SIDE[j][11:3] == bases[i][11:3]) covered = 1'b1;

    // The PTP groups 0x410 and 0x458 are read by the PTP tests
    if (bases[i][11:7] == PTP_BLOCK) covered = 1'b1;
    chk.check(covered, $sformatf("partly mapped group 0x%03h is read", bases[i]));
    chk.note($sformatf("partly mapped group 0x%03h", bases[i]));
  end
  chk.check_eq("partly mapped groups in the register map", bases.size(), 9);
  frame_group_frame_side();
  frame_group_host_side();
endtask

// DELAY written while a frame job may wait for its grant

// First edge whose time is at or above a value, searching from the current clock
function automatic longint unsigned frame_edge_at_or_after(logic [95:0] value);
  longint unsigned edge_num;
  logic [95:0] gap;
  edge_num = tb_if.cycle + 1;
  if (ftime.at(edge_num) < value) begin
    gap = value - ftime.at(edge_num);
    edge_num += longint'(real'(gap[95:32]) / 1.875) - 2;
    if (edge_num < tb_if.cycle + 1) edge_num = tb_if.cycle + 1;
  end
  while (edge_num > tb_if.cycle + 1 && ftime.at(edge_num - 1) >= value) edge_num--;
  while (ftime.at(edge_num) < value) edge_num++;
  return edge_num;
endfunction

// Clock of the compare hit of a SYNC0 rise at a target in ns; with fine codes
// the compare hits 960 units (3.75 ns) early
function automatic longint unsigned frame_sync_hit(logic [63:0] target_ns);
  logic [95:0] value;
  value = {target_ns, 32'h0};
  if (FINE_EN) value = value - 96'h3_C000_0000 + 96'h1;
  return frame_edge_at_or_after(value);
endfunction

// Frames against host DELAY writes in the clocks after their port-0 start of
// frame. A SYNC0 check requested near the start of frame holds the frame job
// back by up to its five operations, so that the frame takes the new value
// for some writes and the old value for others.
task automatic frame_delay_window();
  localparam logic [63:0] SYNC_CYCLE_NS = 64'd2000;
  odc_fpu fpu;
  int frames;
  logic [63:0] sync_start;
  longint unsigned earliest;
  bit check_by_datagram;
  int unsigned window_writes;
  int unsigned boundary_writes;
  int unsigned outside_writes;
  int unsigned second_writes;
  int unsigned range_splits;
  int unsigned datagram_checks;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 160;
  frame_setup();
  fpu = new(42, 1'b0);
  frame_write_delay($urandom_range(400000));
  window_writes = 0;
  boundary_writes = 0;
  outside_writes = 0;
  second_writes = 0;
  range_splits = 0;
  datagram_checks = 0;
  check_by_datagram = 1'b0;

  // Run SYNC0 in cyclic mode, so that a check is requested after each rise
  begin
    longint unsigned path_edge;
    logic [95:0] now;
    now = ftime.at(tb_if.cycle + 10);
    sync_start = now[95:32] + 64'd20_000;
    frame_apb_write(REG_SYNC0_START_LO, sync_start[31:0], path_edge);
    frame_apb_write(REG_SYNC0_START_HI, sync_start[63:32], path_edge);
    frame_apb_write(REG_SYNC0_CYCLE, 32'(SYNC_CYCLE_NS), path_edge);
    frame_apb_write(REG_SYNC0_WIDTH, 32'd200, path_edge);
    frame_apb_write(REG_SYNC_CTRL, 32'h1, path_edge);
    chk.note($sformatf("SYNC0 from %0d ns every %0d ns", sync_start, SYNC_CYCLE_NS));
  end
  earliest = tb_if.cycle + 100;

  for (int f = 0; f < frames; f++) begin
    odc_datagram_t dgs[$];
    longint unsigned sof;
    longint unsigned done;
    longint unsigned hit;
    longint unsigned path_edge;
    logic [95:0] now;
    logic [63:0] count;
    logic [3:0] code;
    logic [31:0] old_delay;
    logic [31:0] new_delay;
    ts_t comp;
    int write_at;
    int second_at;
    int content;
    int pos;
    bit read_frame;
    bit write_frame;
    bit four_byte;
    int unsigned forks_before;
    string what;

    // Place the start of frame a few clocks around a SYNC0 compare hit, or
    // now and then well clear of it
    now = ftime.at(earliest);
    count = (now[95:32] > sync_start) ? (now[95:32] - sync_start) / SYNC_CYCLE_NS + 1 : 0;
    hit = frame_sync_hit(sync_start + count * SYNC_CYCLE_NS);
    while (hit < earliest) begin
      count++;
      hit = frame_sync_hit(sync_start + count * SYNC_CYCLE_NS);
    end
    sof = ($urandom_range(5) == 0) ? hit + 20 + $urandom_range(400) : hit + $urandom_range(8);
    if (sof < earliest) sof = earliest;

    // Pick the write clock: in the window, often early in it, on either
    // boundary, outside it, or none
    case ($urandom_range(19))
      0, 1, 2, 3, 4, 5: write_at = $urandom_range(8, 1);
      6, 7, 8, 9, 10: write_at = $urandom_range(34, 1);
      11: write_at = 34;
      12: write_at = 0;
      13: write_at = 35;
      14, 15: write_at = -$urandom_range(20, 1);
      16, 17: write_at = $urandom_range(70, 36);
      default: write_at = -1000;
    endcase
    second_at = 0;
    if (write_at >= 1 && write_at <= 28 && $urandom_range(7) == 0)
      second_at = $urandom_range(34, write_at + 3);
    if (check_by_datagram && write_at >= 1 && write_at <= 34) write_at = -1000;
    old_delay = fmodel.delay;
    do new_delay = $urandom_range(400000); while (new_delay == old_delay);

    // Fill the frame with a system-time read, a reference write or both
    code = 4'($urandom);
    comp = frame_predict_comp(sof, code);
    content = $urandom_range(2);
    read_frame = content != 1;
    write_frame = content != 0;
    four_byte = $urandom_range(3) == 0;
    pos = 0;
    if (check_by_datagram) begin
      dgs.push_back(frame_dg_read(REG_TIME_DIFF, 4, pos));
      dgs.push_back(frame_dg_read(REG_DG_STATUS, 1, pos + 4));
      pos += 6;
      datagram_checks++;
    end
    if (read_frame && write_frame && $urandom_range(1) == 0) begin
      // One datagram that reads and writes system time
      dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'($urandom_range(3000)), 8, pos,
                                   1'b1));
      pos += 9;
    end else begin
      if (read_frame) begin
        int first;
        int len;
        first = ($urandom_range(3) == 0) ? $urandom_range(3) : 0;
        len = (first == 0) ? 8 : $urandom_range(8 - first, 1);
        dgs.push_back(frame_dg_read(REG_SYSTIME_LO + 12'(first), len, pos));
        pos += len + 1;
      end
      if (write_frame) begin
        logic [63:0] written;
        written = comp[71:8] + 64'($urandom_range(4000)) - 64'd2000;

        // Now and then a written time that puts the range limit between the
        // two values of DELAY
        if ($urandom_range(5) == 0 && write_at >= 1 && write_at <= 34) begin
          ts_t limit;
          ts_t spread;
          spread = ts_t'(new_delay > old_delay ? new_delay - old_delay : old_delay - new_delay) / 2;
          limit = (new_delay < old_delay) ? ts_t'(32'h7FFF_FFFF) - spread :
              -ts_t'(33'h8000_0000) + spread;
          limit = comp - limit - ts_t'(8'h80);
          written = limit[71:8];
          four_byte = 1'b0;
          range_splits++;
        end
        dgs.push_back(frame_dg_write(REG_SYSTIME_LO, written, four_byte ? 4 : 8, pos));
        pos += four_byte ? 5 : 9;
      end
    end
    done = frame_send(sof, code, dgs, pos + 1, 1'b1, fpu);

    // Write DELAY in the chosen clock, and a second value later in the window;
    // a write is on the register path in the clock after its setup clock
    what = "no DELAY write";
    forks_before = fmodel.forks;
    if (write_at > -1000) begin
      clk_rst.before_edge(sof + longint'(write_at) - 1);
      frame_apb_write(REG_DELAY, new_delay, path_edge);
      fmodel.host_write_delay(path_edge, new_delay);
      write_at = int'(longint'(path_edge) - longint'(sof));
      if (write_at >= 1 && write_at <= 34) window_writes++;
      else if (write_at == 0 || write_at == 35) boundary_writes++;
      else outside_writes++;
      what = $sformatf("DELAY 0x%08h to 0x%08h in clock E%0s%0d", old_delay, new_delay,
                       write_at < 0 ? "" : "+", write_at);
      if (second_at != 0 && second_at > write_at + 2) begin
        logic [31:0] third_delay;
        do third_delay = $urandom_range(400000); while (third_delay == new_delay);
        clk_rst.before_edge(sof + longint'(second_at) - 1);
        frame_apb_write(REG_DELAY, third_delay, path_edge);
        fmodel.host_write_delay(path_edge, third_delay);
        second_writes++;
        what = $sformatf("%s, then 0x%08h in clock E+%0d", what, third_delay, path_edge - sof);
      end
    end
    chk.note($sformatf("frame %0d at edge %0d, %0d clocks after a SYNC0 hit, %s%s: %s", f, sof,
                       longint'(sof) - longint'(hit), read_frame ? "read" : "",
                       write_frame ? (read_frame ? " and reference write" : "reference write") : "",
                       what));

    // Compare the registers after the delivery clock, or leave a reference
    // write to be read by datagram in the next frame
    clk_rst.before_edge(done + odc_frame_model::TDIFF_DELIVERY + 4);
    check_by_datagram = write_frame && !read_frame && fmodel.fork_open() && $urandom_range(1) == 0;
    if (!check_by_datagram) begin
      frame_check_dg($sformatf("frame %0d", f));
      frame_clear_dg_status();
    end
    if (fmodel.forks != forks_before)
      chk.note($sformatf("frame %0d: %0d DELAY values, the frame agrees with 0b%0b", f,
                         fmodel.fork_size, fmodel.fork_live));
    earliest = tb_if.cycle + 60;
  end
  clk_rst.before_edge(frame_last_scheduled() + 80);
  frame_check_dg("end");
  frame_finish();

  // Require both values, or the check could not fail on one side
  fmodel.fork_close();
  chk.note($sformatf(
           "%0d writes in the window (%0d with a second one), %0d on its boundaries, %0d outside it, %0d with the range limit between the values, %0d checked by datagram",
           window_writes,
           second_writes,
           boundary_writes,
           outside_writes,
           range_splits,
           datagram_checks
           ));
  chk.note($sformatf(
           "%0d frames with more than one DELAY value: %0d took the value before the writes, %0d the last value, %0d one in between, %0d undecided",
           fmodel.forks,
           fmodel.fork_old,
           fmodel.fork_new,
           fmodel.fork_between,
           fmodel.fork_undecided
           ));
  chk.check(fmodel.fork_old != 0, "some frame took DELAY from before a write in its window");
  chk.check(fmodel.fork_new != 0, "some frame took DELAY from after a write in its window");
endtask

// Host clear of a status register that must be on the register path in
// clock path, reported to the model
task automatic frame_clear_at(longint unsigned path, logic [11:0] addr, logic [31:0] mask,
                              string what);
  longint unsigned path_edge;
  clk_rst.before_edge(path - 1);
  frame_apb_write(addr, mask, path_edge);
  chk.check_eq({what, ": clear on the path in the planned clock"}, path_edge, path);
  case (addr)
    REG_RX_STATUS: fmodel.host_clear_rx_status(path_edge, mask);
    REG_DG_STATUS: fmodel.host_clear_dg_status(path_edge, 11'(mask));
    default: fmodel.host_clear_irq(path_edge, mask);
  endcase
endtask

// Read a status bit once every event has landed and compare it with the
// outcome that the specification gives for the clear, and the register with
// the model
task automatic frame_clear_result(logic [11:0] addr, int index, bit expected, string what);
  logic [31:0] data;
  logic [31:0] model;
  logic [31:0] mask;
  bit known;
  longint unsigned path_edge;
  frame_apb_read(addr, data, path_edge);
  chk.check_eq({what, ": bit after the clear"}, data[index], expected);
  mask = '1;
  if (addr == REG_IRQ_STATUS) begin
    fmodel.resolve(path_edge);
    mask = '0;
    mask[IRQ_RX_DONE] = 1'b1;
    mask[IRQ_TIME_DIFF] = 1'b1;
    mask[IRQ_DG_ERR] = 1'b1;
    mask[IRQ_SPEED] = 1'b1;
    model = fmodel.observe_irq(mask, data, known, path_edge);
    if (path_edge < fmodel.settle[REG_IRQ_STATUS[11:3]]) known = 1'b0;
  end else begin
    model = fmodel.observe_reg(addr, path_edge, data, known);
  end
  if (!known) chk.check(1'b0, {what, ": model has no settled value"});
  else chk.check_eq({what, ": register against the model"}, data & mask, model & mask);
  ring_clear_status();
endtask

// Host read that must be on the register path in clock path, with one bit
// compared against the value that the specification gives for that clock
task automatic frame_read_at(longint unsigned path, logic [11:0] addr, int index, bit expected,
                             string what);
  logic [31:0] data;
  longint unsigned path_edge;
  clk_rst.before_edge(path - 1);
  frame_apb_read(addr, data, path_edge);
  chk.check_eq({what, ": read on the path in the planned clock"}, path_edge, path);
  chk.check_eq({what, ": bit as read"}, data[index], expected);
endtask

// Measurement whose completion clock is known: a late datagram arm completes
// a one-port measurement two clocks after it reaches the latches, and with
// more ports the next start of frame closes it. Returns the completion clock.
function automatic longint unsigned frame_late_arm(odc_fpu fpu);
  odc_datagram_t dgs[$];
  odc_datagram_t none[$];
  longint unsigned at;
  longint unsigned done;
  at = tb_if.cycle + 40;
  dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
  done = frame_send(at, 5'd6, dgs, 10, 1'b1, fpu);
  if (NUM_PORTS == 1) return at + longint'(fpu.byte_clock(2)) + 4;
  void'(frame_send(done + 50, 5'd7, none, 10, 1'b1, fpu));
  return done + 51;
endfunction

// Host clears of sticky bits of RX_STATUS, DG_STATUS and IRQ_STATUS one clock
// before, in and one clock after the clock in which their event sets them.
// A clear in that clock or earlier leaves the bit set. DONE is set at the end
// of the clock before the completion clock, and its clears and reads around
// the completion clock run alone, under their own name.
task automatic frame_status_clear(bit done_at_completion = 1'b0);
  odc_fpu fpu;
  odc_datagram_t none[$];
  frame_setup();
  fpu = new(42, 1'b0);
  if (done_at_completion) begin
    for (int d = -1; d <= 1; d++) begin
      longint unsigned complete;
      string when;
      when = $sformatf("%0d clocks from the completion clock", d);
      chk.note({"DONE written with one ", when});
      complete = frame_late_arm(fpu);
      frame_clear_at(complete + longint'(d), REG_RX_STATUS, 32'h1, "DONE");
      clk_rst.before_edge(frame_last_scheduled() + 60);
      frame_clear_result(REG_RX_STATUS, 0, d < 0, {"DONE, clear ", when});
    end

    // Read DONE and ARMED just before and in the completion clock
    for (int d = -1; d <= 0; d++) begin
      longint unsigned complete;
      string when;
      when = $sformatf("%0d clocks from the completion clock", d);
      chk.note({"RX_STATUS and RX_ARM read ", when});
      complete = frame_late_arm(fpu);
      frame_read_at(complete + longint'(d), REG_RX_STATUS, 0, d == 0, {"DONE, read ", when});
      clk_rst.before_edge(frame_last_scheduled() + 60);
      complete = frame_late_arm(fpu);
      frame_read_at(complete + longint'(d), REG_RX_ARM, 0, d < 0, {"ARMED, read ", when});
      clk_rst.before_edge(frame_last_scheduled() + 60);
    end
    frame_finish();
    return;
  end

  for (int d = -1; d <= 1; d++) begin
    longint unsigned at;
    longint unsigned done;
    longint unsigned complete;
    longint unsigned clear_edge;
    string when;
    when = $sformatf("clear %0d clocks from the set", d);

    chk.note($sformatf("BAD_FRAME in the frame-end clock F and IRQ_DG_ERR in F + 1, %s", when));
    at = tb_if.cycle + 40;
    done = frame_send(at, 5'd3, none, 20, 1'b0, fpu);
    frame_clear_at(done + longint'(d), REG_DG_STATUS, 32'h4, "BAD_FRAME");
    clk_rst.before_edge(done + 60);
    frame_clear_result(REG_DG_STATUS, 2, d <= 0, {"BAD_FRAME, ", when});
    at = tb_if.cycle + 40;
    done = frame_send(at, 5'd4, none, 20, 1'b0, fpu);
    frame_clear_at(done + 1 + longint'(d), REG_IRQ_STATUS, 32'(1) << IRQ_DG_ERR, "IRQ_DG_ERR");
    clk_rst.before_edge(done + 60);
    frame_clear_result(REG_IRQ_STATUS, IRQ_DG_ERR, d <= 0, {"IRQ_DG_ERR, ", when});

    chk.note($sformatf("IRQ_TIME_DIFF in the delivery clock F + 43, %s", when));
    begin
      odc_datagram_t dgs[$];
      ts_t comp;
      at = tb_if.cycle + 40;
      comp = frame_predict_comp(at, 5'd5);
      dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'd20, 8, 4));
      done = frame_send(at, 5'd5, dgs, 16, 1'b1, fpu);
    end
    frame_clear_at(done + SEQ_BUDGET + 1 + longint'(d), REG_IRQ_STATUS,
                   32'(1) << IRQ_TIME_DIFF, "IRQ_TIME_DIFF");
    clk_rst.before_edge(done + SEQ_BUDGET + 60);
    frame_clear_result(REG_IRQ_STATUS, IRQ_TIME_DIFF, d <= 0, {"IRQ_TIME_DIFF, ", when});

    // A gigabit start of frame with code 30 after one at 100 Mb/s sets
    // CODE_RANGE, SPEED_CHANGED and IRQ_SPEED at the end of clock s + 1
    chk.note($sformatf("CODE_RANGE, SPEED_CHANGED and IRQ_SPEED in s + 1, %s", when));
    for (int round = 0; round < 2; round++) begin
      at = tb_if.cycle + 40;
      done = frame_send(at, 5'd2, none, 20, 1'b1, fpu);
      clk_rst.before_edge(done + 60);
      ring_clear_status();
      at = tb_if.cycle + 40;
      done = frame_send(at, 5'd30, none, 20, 1'b1, gbe_fpu(), 1'b1);
      if (round == 0) begin
        frame_clear_at(at + 1 + longint'(d), REG_RX_STATUS, 32'h0100_0010,
                       "CODE_RANGE and SPEED_CHANGED");
        clk_rst.before_edge(done + 60);
        frame_clear_result(REG_RX_STATUS, 4, d <= 0 && GBE_EN, {"CODE_RANGE, ", when});
      end else begin
        frame_clear_at(at + 1 + longint'(d), REG_IRQ_STATUS, 32'(1) << IRQ_SPEED, "IRQ_SPEED");
        clk_rst.before_edge(done + 60);
        frame_clear_result(REG_IRQ_STATUS, IRQ_SPEED, d <= 0 && GBE_EN, {"IRQ_SPEED, ", when});
      end
    end

    // With one port the arm itself is on the register path two clocks before
    // the completion clock, so the early clear of DONE goes one clock earlier
    chk.note($sformatf("DONE in the clock before the completion clock, %s", when));
    complete = frame_late_arm(fpu);
    clear_edge = complete - 1 + longint'(d);
    if (NUM_PORTS == 1 && d < 0) clear_edge--;
    frame_clear_at(clear_edge, REG_RX_STATUS, 32'h1, "DONE");
    clk_rst.before_edge(frame_last_scheduled() + 60);
    frame_clear_result(REG_RX_STATUS, 0, d <= 0, {"DONE, ", when});

    chk.note($sformatf("IRQ_RX_DONE in the completion clock, %s", when));
    complete = frame_late_arm(fpu);
    frame_clear_at(complete + longint'(d), REG_IRQ_STATUS, 32'(1) << IRQ_RX_DONE, "IRQ_RX_DONE");
    clk_rst.before_edge(frame_last_scheduled() + 60);
    frame_clear_result(REG_IRQ_STATUS, IRQ_RX_DONE, d <= 0, {"IRQ_RX_DONE, ", when});
  end

  // With the sequencer idle, a port job is granted in its request clock r + 2
  // of a capture sampled at edge r, and its last result in r + 7 sets
  // TAG_MISMATCH. A clear in r + 1 comes before any result can exist.
  if (NUM_PORTS > 1) begin
    longint unsigned offsets[4] = '{1, 7, 8, SEQ_BUDGET + 7};
    for (int n = 0; n < 4; n++) begin
      odc_datagram_t dgs[$];
      longint unsigned at;
      longint unsigned done;
      longint unsigned back;
      chk.note($sformatf("TAG_MISMATCH of port 1, clear in clock r + %0d of its capture",
                         offsets[n]));
      at = tb_if.cycle + 40;
      back = at + 400;
      dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
      frame_put_sof(1, back, 5'd7, 1'b1);
      done = frame_send(at, 5'd8, dgs, 20, 1'b1, fpu);
      frame_clear_at(back + offsets[n], REG_RX_STATUS, 32'(1) << 21, "TAG_MISMATCH");
      void'(frame_send(done + 50, 5'd9, none, 10, 1'b1, fpu));
      clk_rst.before_edge(frame_last_scheduled() + 60);
      frame_clear_result(REG_RX_STATUS, 21, offsets[n] <= 7 && GBE_EN && LOOP_DIFF_EN,
                         $sformatf("TAG_MISMATCH, clear in r + %0d", offsets[n]));
    end
  end
  frame_finish();
endtask

task automatic run_frame_test(string name, output bit found);
  found = 1'b1;
  frame_regs_open = 0;
  case (name)
    "frame_systime_read": frame_systime_read();
    "frame_tdiff": frame_tdiff();
    "frame_tdiff_delivery": frame_tdiff_delivery();
    "frame_arm_abort": frame_arm_abort(1'b0);
    "frame_arm_abort_same_clock": frame_arm_abort(1'b1);
    "frame_meet": frame_meet();
    "frame_bad_abort": frame_bad_abort();
    "frame_ref_rw": frame_ref_rw();
    "frame_spacing": frame_spacing();
    "frame_end_meets_sof": frame_end_meets_sof();
    "frame_wrap32": frame_wrap32();
    "frame_arm": frame_arm();
    "frame_main_path": frame_main_path();
    "frame_step_mid": frame_step_mid();
    "frame_random": frame_random();
    "frame_master": frame_master();
    "frame_ignored": frame_ignored();
    "frame_loop_range": frame_loop_range();
    "frame_frac_read": frame_frac_read();
    "frame_reset_mid": frame_reset_mid();
    "frame_snapshot": frame_snapshot();
    "frame_host_arm_timing": frame_host_arm_timing();
    "frame_port_edges": frame_port_edges();
    "frame_arm_meet": frame_arm_meet();
    "frame_open_points": frame_open_points();
    "frame_errors": frame_errors();
    "frame_end_byte": frame_end_byte();
    "frame_group_unmapped": frame_group_unmapped();
    "frame_delay_window": frame_delay_window();
    "frame_status_clear": frame_status_clear();
    "frame_status_clear_done": frame_status_clear(1'b1);
    default: found = 1'b0;
  endcase
endtask
