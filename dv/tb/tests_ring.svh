// Otley-DC cable redundancy tests

// Built downstream ports, the ports that a REV bit can reverse
function automatic logic [3:1] ring_ports();
  logic [3:1] mask;
  mask = '0;
  for (int k = 1; k < MAX_PORTS; k++) if (k < NUM_PORTS) mask[k] = 1'b1;
  return mask;
endfunction

function automatic bit ring_taken(bit value);
  return value && RING_EN;
endfunction

// Register helpers

task automatic ring_write_rfwd(int port, logic [31:0] value);
  longint unsigned path_edge;
  frame_apb_write(REG_RFWD1 + 12'(4 * (port - 1)), value, path_edge);
  fmodel.host_write_rfwd(path_edge, port, value);
endtask

// Host write of RING; the environment reports it to the model
task automatic ring_write_rev(logic [3:1] rev);
  longint unsigned path_edge;
  frame_apb_write(REG_RING, {28'h0, rev, 1'b0}, path_edge);
endtask

// Host write that must be on the register path in clock path
task automatic ring_write_at(longint unsigned path, logic [11:0] addr, logic [31:0] data,
                             input string what);
  longint unsigned path_edge;
  clk_rst.before_edge(path - 1);
  frame_apb_write(addr, data, path_edge);
  chk.check_eq({what, ": write on the path in the planned clock"}, path_edge, path);
endtask

task automatic ring_read_at(longint unsigned path, logic [11:0] addr, output logic [31:0] data,
                            input string what);
  longint unsigned path_edge;
  clk_rst.before_edge(path - 1);
  frame_apb_read(addr, data, path_edge);
  chk.check_eq({what, ": read on the path in the planned clock"}, path_edge, path);
endtask

// Read a register on the path in clock path and compare it with the model
task automatic ring_check_at(longint unsigned path, logic [11:0] addr, string what);
  logic [31:0] data;
  logic [31:0] expected;
  bit known;
  ring_read_at(path, addr, data, what);
  expected = fmodel.reg_value(addr, path, known);
  if (!known)
    chk.check(1'b0, $sformatf(
              "%s (0x%03h): model has no settled value in clock %0d", what, addr, path));
  else chk.check_eq($sformatf("%s (0x%03h) in clock %0d", what, addr, path), data, expected);
endtask

// Compare the registers of the addition with the model; DG_STATUS may be
// left open by the model where strict is clear
task automatic ring_check_regs(string what, bit strict = 1'b1);
  frame_check_reg({what, " RING"}, REG_RING);
  frame_check_reg({what, " LINK"}, REG_LINK);
  frame_check_reg({what, " RFWD1"}, REG_RFWD1);
  frame_check_reg({what, " RFWD2"}, REG_RFWD2);
  frame_check_reg({what, " RFWD3"}, REG_RFWD3);
  frame_check_reg({what, " FWD_SPEED"}, REG_FWD_SPEED);
  frame_check_reg({what, " DG_STATUS"}, REG_DG_STATUS, strict);
endtask

// Compare IRQ_STATUS bit IRQ_LINK with the model, in the clock of the read
task automatic ring_check_irq_link(string what);
  logic [31:0] data;
  logic [31:0] expected;
  bit known;
  longint unsigned path_edge;
  frame_apb_read(REG_IRQ_STATUS, data, path_edge);
  expected = fmodel.irq_bits(known, path_edge);
  chk.check_eq({what, " IRQ_STATUS bit IRQ_LINK"}, data[IRQ_LINK], expected[IRQ_LINK]);
endtask

// Clear every sticky bit the ring tests look at
task automatic ring_clear_status();
  longint unsigned path_edge;
  fmodel.resolve(tb_if.cycle);
  frame_apb_write(REG_RX_STATUS, 32'hFFFF_FFFF, path_edge);
  fmodel.host_clear_rx_status(path_edge, 32'hFFFF_FFFF);
  frame_apb_write(REG_DG_STATUS, 32'h7FF, path_edge);
  fmodel.host_clear_dg_status(path_edge, 11'h7FF);
  frame_apb_write(REG_LINK, 32'h0000_0F00, path_edge);
  frame_apb_write(REG_IRQ_STATUS, (32'(1) << NUM_IRQ) - 1, path_edge);
  fmodel.host_clear_irq(path_edge, (32'(1) << NUM_IRQ) - 1);
endtask

// Reset with forwarding constants of both orientations
task automatic ring_setup();
  frame_setup();
  for (int k = 1; k < NUM_PORTS; k++) begin
    frame_write_fwd(k, 32'(k * 4100 + 37));
    ring_write_rfwd(k, 32'(k * 3900 + 91));
  end
endtask

// Frame helpers

// Frame at port-0 edge s, seen pre[k] clocks earlier on a port it crosses
// first and post[k] clocks later on a port it comes back to; zero leaves a
// port out. Returns the frame end.
function automatic longint unsigned ring_frame(
    longint unsigned s, odc_datagram_t dgs[$], int pre[4], int post[4], int end_byte = 2,
    bit ok = 1'b1, logic [4:0] code0 = 5'd6, bit gbe0 = 1'b0, logic [3:1] gbek = '0);
  odc_fpu fpu;
  if (gbe0) fpu = gbe_fpu();
  else fpu = new(42, 1'b0);
  for (int k = 1; k < MAX_PORTS; k++) begin
    if (pre[k] > 0)
      frame_put_sof(k, s - longint'(pre[k]), 5'($urandom_range(gbek[k] ? 29 : 15)), gbek[k]);
    if (post[k] > 0)
      frame_put_sof(k, s + longint'(post[k]), 5'($urandom_range(gbek[k] ? 29 : 15)), gbek[k]);
  end
  return frame_send(s, code0, dgs, end_byte, ok, fpu, gbe0);
endfunction

// Frame with nothing in it, only to open and close a frame context
function automatic longint unsigned ring_empty_frame(longint unsigned s, bit gbe0 = 1'b0);
  odc_datagram_t none[$];
  int zero[4] = '{0, 0, 0, 0};
  return ring_frame(s, none, zero, zero, 2, 1'b1, 5'($urandom_range(15)), gbe0);
endfunction

// First port-0 edge that keeps the spacing after everything scheduled
function automatic longint unsigned ring_next_sof(int gap = 50);
  return frame_last_scheduled() + longint'(gap);
endfunction

// Frame with an 8-byte (or 4-byte) reference write a few ns behind the
// compensated time, and its circulating mark
function automatic longint unsigned ring_ref_frame_pre(longint unsigned s, bit mark, bit four_byte,
                                                       int pre[4], bit gbe0, logic [3:1] gbek,
                                                       logic [4:0] code0);
  odc_datagram_t dgs[$];
  int zero[4] = '{0, 0, 0, 0};
  longint unsigned done;
  ts_t comp;
  comp = frame_predict_comp(s, code0, gbe0);
  dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8] - 64'd3, four_byte ? 4 : 8, 4));
  done = ring_frame(s, dgs, pre, zero, 16, 1'b1, code0, gbe0, gbek);
  frame_put_circ(done, mark);
  return done;
endfunction

function automatic longint unsigned ring_ref_frame(longint unsigned s, bit mark,
                                                   bit four_byte = 1'b0);
  int zero[4] = '{0, 0, 0, 0};
  return ring_ref_frame_pre(s, mark, four_byte, zero, 1'b0, 3'b000, 5'($urandom_range(15)));
endfunction

// Wait for the schedule and for a difference in flight
task automatic ring_settle();
  clk_rst.before_edge(frame_last_scheduled() + SEQ_BUDGET + 10);
endtask

// Put the written orientation in force with an empty frame, then write
// DELAY so that the flag of the change is cleared
task automatic ring_orient(logic [3:1] rev, logic [31:0] delay_value = 32'h0000_0480);
  ring_write_rev(rev);
  void'(ring_empty_frame(ring_next_sof()));
  ring_settle();
  frame_write_delay(delay_value);
endtask

// First clock from after in which o_irq is high, watched up to a limit
task automatic ring_irq_rise(longint unsigned after, int limit, output longint unsigned rise);
  rise = 0;
  for (longint unsigned x = after; x < after + longint'(limit); x++) begin
    clk_rst.before_edge(x);
    if (tb_if.irq === 1'b1) begin
      rise = x;
      return;
    end
  end
endtask

// Host step of delta ns that lands in clock land, three clocks after its
// high word is on the path
task automatic ring_step_at(longint unsigned land, logic [63:0] delta);
  longint unsigned path_edge;
  frame_apb_write(REG_STEP_LO, delta[31:0], path_edge);
  ring_write_at(land - 3, REG_STEP_HI, delta[63:32], "STEP_HI");
  ftime.step(land, land, delta);
  fmodel.step(land, land);
endtask

// Starts of frame in the window of a reversed port

// A reversed port with no, one and two starts of frame between two port-0
// starts of frame, one in the clock of the port-0 start of frame that opens
// the window and one in the clock of the measured one
task automatic ring_window();
  logic [3:1] ports;
  int cases[4];
  int next_cases[4];
  longint unsigned c_prev;
  int zero[4] = '{0, 0, 0, 0};
  odc_datagram_t none[$];
  ring_setup();
  ports = ring_ports();
  chk.note($sformatf("ports %03b reversed", ports));
  ring_write_rev(ports);

  // Cases of each port: 0 none, 1 one, 2 two, 3 one in the clock of the
  // window's first port-0 start of frame, 4 one in the clock of the measured
  // start of frame only
  foreach (cases[k]) cases[k] = k % 5;
  c_prev = ring_next_sof();
  for (int k = 1; k < MAX_PORTS; k++) if (cases[k] == 3) frame_put_sof(k, c_prev, 5'(k), 1'b0);
  void'(ring_frame(c_prev, none, zero, zero));

  for (int round = 0; round < 10; round++) begin
    longint unsigned s;
    longint unsigned c;
    longint unsigned done;
    logic [3:0] expect_valid;

    // Arm after the window's first start of frame, which must not take the arm
    if (tb_if.cycle + 1 < c_prev + 4) clk_rst.before_edge(c_prev + 4);
    s = tb_if.cycle + 150 + longint'($urandom_range(40));
    expect_valid = 4'b0001;
    foreach (next_cases[k]) next_cases[k] = (k + round + 1) % 5;
    for (int k = 1; k < MAX_PORTS; k++) begin
      case (cases[k])
        1: frame_put_sof(k, s - longint'($urandom_range(60, 1)), 5'($urandom_range(15)));
        2: begin
          frame_put_sof(k, tb_if.cycle + 2 + longint'($urandom_range(50)), 5'($urandom_range(15)));
          frame_put_sof(k, s - 1 - longint'($urandom_range(2) * 30), 5'($urandom_range(15)));
        end
        4: frame_put_sof(k, s, 5'($urandom_range(15)));
        default: ;
      endcase
      if (cases[k] >= 1 && cases[k] <= 3 && k < NUM_PORTS) expect_valid[k] = 1'b1;
    end
    chk.note($sformatf("round %0d: window cases %0d %0d %0d", round, cases[1], cases[2], cases[3]));
    frame_host_arm();
    done = ring_frame(s, none, zero, zero);

    // The closing frame; a start of frame in its clock belongs to the next window
    c = done + 50 + longint'($urandom_range(30));
    for (int k = 1; k < MAX_PORTS; k++) if (next_cases[k] == 3) frame_put_sof(k, c, 5'(k + round));
    void'(ring_frame(c, none, zero, zero));
    clk_rst.before_edge(c + SEQ_BUDGET + 10);
    frame_check_rx($sformatf("window round %0d", round));
    if (RING_EN) chk.check_eq("model: ports with a capture", fmodel.rx_valid, expect_valid);
    c_prev = c;
    cases  = next_cases;
  end
  // A step between a reversed capture's start of frame and the port-0 start
  // of frame flags the measurement, one before that start of frame does not
  for (int round = 0; round < 4; round++) begin
    int pre[4];
    longint unsigned s;
    longint unsigned land;
    pre = '{0, 40, 40, 40};
    clk_rst.before_edge(frame_last_scheduled() + 2);
    s = tb_if.cycle + 200;
    case (round)
      0: land = s - 41;
      1: land = s - 40;
      2: land = s - 1;
      default: land = s;
    endcase
    chk.note($sformatf("step landing %0d clocks before the port-0 start of frame", s - land));
    frame_host_arm();
    void'(ring_frame(s, none, pre, zero, 2));
    ring_step_at(land, 64'd25);
    void'(ring_empty_frame(ring_next_sof()));
    ring_settle();
    frame_check_rx($sformatf("step %0d clocks before the start of frame", s - land));
    if (RING_EN && NUM_PORTS > 1) chk.check_eq("model: INVALID", fmodel.rx_invalid, round != 0);
  end
  chk.note($sformatf("%0d reversed captures", fmodel.ring.reversed_captures));
  if (RING_EN && NUM_PORTS > 1)
    chk.check(fmodel.ring.reversed_captures > 10, "reversed captures taken");
  frame_finish();
endtask

// REV and REV_ACTIVE to the clock: a write in the clock of a start of frame,
// in the clock before it and well before it, and the stale event of the change
task automatic ring_orientation();
  logic [3:1] ports;
  logic [3:1] rev;
  ring_setup();
  ports = ring_ports();
  frame_write_delay(32'h0000_0200);
  for (int round = 0; round < 20; round++) begin
    longint unsigned s;
    longint unsigned w;
    logic [3:1] pick;
    pick = ports & 3'(round % 7 + 1);
    if (pick == '0) pick = ports;
    rev = fmodel.ring.rev_at(tb_if.cycle + 1) ^ pick;
    s   = ring_next_sof(120);
    void'(ring_empty_frame(s));
    case (round % 5)
      0, 1: w = s - 20;
      2: w = s - 2;
      3: w = s - 1;
      default: w = s;
    endcase
    chk.note($sformatf("round %0d: REV %03b written on the path in clock s - %0d", round, rev, s - w
             ));
    ring_write_at(w, REG_RING, {28'h0, rev, 1'b0}, "RING");
    case (round % 5)
      0: begin
        ring_check_at(s, REG_RING, "RING in the clock of the start of frame");
        ring_check_at(s + 3, REG_DG_STATUS, "DG_STATUS after the change");
      end
      1: begin
        ring_check_at(s + 1, REG_RING, "RING in the clock after the start of frame");
        ring_check_at(s + 4, REG_DG_STATUS, "DG_STATUS after the change");
      end
      2: begin
        ring_check_at(s + 1, REG_DG_STATUS, "DG_STATUS one clock after the change");
        ring_check_at(s + 4, REG_RING, "RING after the start of frame");
      end
      3: begin
        ring_check_at(s + 2, REG_DG_STATUS, "DG_STATUS two clocks after the change");
        ring_check_at(s + 5, REG_RING, "RING written in the clock before the start of frame");
      end
      default: begin
        ring_check_at(s + 3, REG_DG_STATUS,
                      "DG_STATUS after a start of frame that changed nothing");
        ring_check_at(s + 6, REG_RING, "RING written in the clock of the start of frame");
      end
    endcase
    if (RING_EN && round % 5 == 4)
      chk.check(fmodel.ring.rev_active_at(s + 1) == fmodel.ring.rev_active_at(s),
                "model: a write in the clock of a start of frame waits for the next one");

    // Take the value in the next frame if it waited, then clear the flag
    void'(ring_empty_frame(ring_next_sof()));
    ring_settle();
    ring_check_regs($sformatf("round %0d", round));
    frame_write_delay(32'h0000_0200 + 32'(round));
  end
  chk.note($sformatf("%0d changes of the orientation", fmodel.ring.rev_changes));
  if (RING_EN && NUM_PORTS > 1) chk.check(fmodel.ring.rev_changes >= 16, "the rounds changed it");
  frame_finish();
endtask

// Reversed loop differences: 32-bit wrap, both orientations on one node and
// mixed speeds, against the model
task automatic ring_loop();
  logic [3:1] ports;
  ring_setup();
  ports = ring_ports();
  for (int k = 1; k < NUM_PORTS; k++) begin
    frame_write_fwd(k, 32'($urandom_range(150000)));
    ring_write_rfwd(k, 32'($urandom_range(150000)));
  end
  for (int c = 0; c < 12; c++) begin
    odc_datagram_t dgs[$];
    logic [3:1] rev;
    logic [3:1] gbek;
    bit gbe0;
    int pre[4];
    int post[4];
    longint unsigned s;
    longint unsigned done;
    logic [95:0] now;
    logic [63:0] target;
    int offset_ns;

    // Orientation, speeds and matching tags of both constants
    case (c % 4)
      0: rev = ports;
      1: rev = ports & 3'b010;
      2: rev = ports & 3'b101;
      default: rev = 3'($urandom) & ports;
    endcase
    gbe0 = (c % 3 == 1) && GBE_EN;
    gbek = GBE_EN ? 3'($urandom) : 3'b000;
    if (c < 2) gbek = {3{gbe0}};
    gbe_write_fwd_speed(gbe_tags(gbe0, gbek) | (gbe_tags(gbe0, gbek) << 8));
    ring_write_rev(rev);

    // Put the port-0 edge just after a 2^32 ns boundary, so that a reversed
    // port sees the frame before it, or just before one for the forward ports
    s = tb_if.cycle + 400;
    offset_ns = (c % 2 == 0) ? 5 + 40 * c : -(5 + 40 * c);
    target = {32'(c + 3), 32'h0} + 64'(longint'(offset_ns));
    now = ftime.at(s);
    clk_rst.before_edge(tb_if.cycle + 4);
    if (c % 3 == 0) frame_host_step(target - now[95:32]);
    else frame_write_offset(fmodel.offset + target - now[95:32]);
    if (s < tb_if.cycle + SEQ_BUDGET + 60) $error("loop case %0d: the step came too late", c);
    now = ftime.at(s);

    foreach (pre[k]) begin
      pre[k]  = 0;
      post[k] = 0;
    end
    for (int k = 1; k < MAX_PORTS; k++) begin
      if (rev[k]) pre[k] = (c % 2 == 0) ? 2 + 23 * k + c : 1 + $urandom_range(100);
      else post[k] = (c % 2 == 1) ? 2 + 19 * k + c : 1 + $urandom_range(100);
    end
    chk.note($sformatf(
             "case %0d: REV %03b, port 0 at %s, gigabit ports %03b, edge at %0h ns",
             c,
             rev,
             gbe0 ? "1 Gb/s" : "100 Mb/s",
             gbek,
             now[95:32]
             ));
    if (c % 2 == 0) begin
      frame_host_arm();
    end else begin
      dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 3));
    end
    done = ring_frame(s, dgs, pre, post, 8, 1'b1, 5'($urandom_range(gbe0 ? 31 : 15)), gbe0, gbek);

    // Close the measurement
    void'(ring_empty_frame(done + 60, gbe0));
    ring_settle();
    frame_check_rx($sformatf("loop case %0d", c));
    ring_check_regs($sformatf("loop case %0d", c));
    ring_clear_status();
  end
  frame_finish();
endtask

// RING written by datagram

// Host read with its setup phase sampled at edge setup, which must be on the
// path in clock path; the transfer waits for datagram accesses that compete
task automatic ring_read_setup(longint unsigned setup, longint unsigned path, logic [11:0] addr,
                               string what);
  logic [31:0] data;
  logic [31:0] expected;
  bit known;
  longint unsigned path_edge;
  clk_rst.before_edge(setup);
  frame_apb_read(addr, data, path_edge);
  chk.check_eq({what, ": setup edge"}, apb.last.setup_edge, setup);
  chk.check_eq({what, ": read on the path in the clock after the datagram accesses"}, path_edge,
               path);
  chk.check_eq({what, ": completes two clocks after it is placed"}, apb.last.done_edge, path + 1);
  expected = fmodel.reg_value(addr, path_edge, known);
  if (!known) chk.check(1'b0, {what, ": model has no settled value"});
  else chk.check_eq($sformatf("%s (0x%03h) in clock %0d", what, addr, path_edge), data, expected);
endtask

// A RING write by datagram in good, bad and aborted frames, after the other
// commits and after a byte of the frame-end clock, and one that lands while
// a measurement is armed
task automatic ring_dg_write();
  logic [3:1] ports;
  int zero[4] = '{0, 0, 0, 0};
  ring_setup();
  ports = ring_ports();
  frame_write_delay(32'h0000_0100);
  for (int round = 0; round < 12; round++) begin
    odc_datagram_t dgs[$];
    longint unsigned s;
    longint unsigned done;
    longint unsigned compete;
    logic [3:1] rev;
    bit with_delay;
    bit with_offset;
    bit end_byte;
    bit ok;
    int commits;
    rev = fmodel.ring.rev_at(tb_if.cycle + 1) ^ (ports == '0 ? 3'b111 : ports);
    with_delay = round % 4 == 1 || round % 4 == 3;
    with_offset = round % 4 >= 2;
    end_byte = round % 3 == 2;
    ok = round != 5;
    s = ring_next_sof();
    dgs.push_back(frame_dg_write(REG_RING, 64'({rev, 1'b0}), 1, 2));
    if (with_delay) dgs.push_back(frame_dg_write(REG_DELAY, 64'(32'h0000_0100 + round), 4, 4));
    if (with_offset) dgs.push_back(frame_dg_write(REG_OFFSET_LO, fmodel.offset, 8, 9));
    chk.note($sformatf(
             "round %0d: RING %03b by datagram%s%s%s, %s end",
             round,
             rev,
             with_delay ? " with DELAY" : "",
             with_offset ? " with OFFSET" : "",
             end_byte ? " and a read byte in the frame-end clock" : "",
             ok ? "good" : "bad"
             ));
    if (round == 7) begin
      // Aborted by the next start of frame
      done = ring_frame(s, dgs, zero, zero, 20, 1'b1);
      fstim[done].dg_frame_end = 1'b0;
      void'(ring_empty_frame(done));
      ring_settle();
      ring_check_regs("after an aborted frame");
      frame_check_dg("after an aborted frame");
      continue;
    end
    done = ring_frame(s, dgs, zero, zero, 20, ok);
    if (end_byte) begin
      odc_slot_t slot;
      slot = '{
          at: 0,
          frame_end: 1'b0,
          ok: 1'b0,
          addr: REG_RX_STATUS,
          rd: 1'b1,
          wr: 1'b0,
          wdata: 8'h00
      };
      frame_put_slot(done, slot);
    end

    // The RING commit competes after the DELAY and OFFSET commits, one clock
    // later when a byte of the frame-end clock took the path first
    commits = int'(with_delay) + int'(with_offset);
    compete = done + 1 + longint'(commits) + longint'(end_byte);
    if (ok && RING_EN) begin
      ring_read_setup(compete, compete + 2, REG_RING, "RING read set up in the RING commit clock");
    end else begin
      ring_read_setup(compete, compete + 1, REG_RING, "RING read with no RING commit");
    end
    ring_settle();
    frame_check_dg($sformatf("round %0d", round));

    // The next start of frame puts the new value in force
    void'(ring_empty_frame(ring_next_sof()));
    ring_settle();
    ring_check_regs($sformatf("round %0d", round));
    frame_write_delay(32'h0000_0100);
  end

  // A commit before the clock of the reading setup: the read sees the old value
  begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    logic [3:1] rev;
    rev = fmodel.ring.rev_at(tb_if.cycle + 1) ^ ports;
    dgs.push_back(frame_dg_write(REG_RING, 64'({rev, 1'b0}), 1, 2));
    done = ring_frame(ring_next_sof(), dgs, zero, zero, 20);
    ring_read_setup(done, done + 1, REG_RING,
                    "RING read on the path in the clock before the commit");
    ring_read_setup(done + 3, done + 4, REG_RING, "RING read after the commit");
    ring_settle();
  end

  // Bytes 1 to 3 carry no writable bit
  begin
    odc_datagram_t dgs[$];
    dgs.push_back(frame_dg_write(REG_RING + 12'h1, 64'hFF_FFFF, 3, 2));
    void'(ring_frame(ring_next_sof(), dgs, zero, zero, 20));
    ring_settle();
    void'(ring_empty_frame(ring_next_sof()));
    ring_settle();
    ring_check_regs("after a write of bytes 1 to 3");
    frame_check_dg("after a write of bytes 1 to 3");
  end

  // A RING commit that takes effect while a measurement is armed: the start
  // of frame that puts it in force closes the ports without a capture, and
  // the captures already taken convert with the constant of their orientation
  for (int round = 0; round < 4; round++) begin
    odc_datagram_t dgs[$];
    logic [3:1] rev_now;
    int pre[4];
    int post[4];
    longint unsigned s;
    longint unsigned done;
    rev_now = (round % 2 == 0) ? ports & 3'b011 : ports & 3'b100;
    ring_orient(rev_now);
    foreach (pre[k]) begin
      pre[k]  = 0;
      post[k] = 0;
    end
    for (int k = 1; k < MAX_PORTS; k++) begin
      if (rev_now[k]) pre[k] = 10 + 7 * k;
      else if (k == 1 || round >= 2) post[k] = 30 + 9 * k;
    end
    chk.note($sformatf(
             "measurement in orientation %03b, RING %03b by datagram in the frame",
             rev_now,
             rev_now ^ ports
             ));
    dgs.push_back(frame_dg_write(REG_RING, 64'({rev_now ^ ports, 1'b0}), 1, 2));
    if (round % 2 == 1) dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 3));
    else frame_host_arm();
    s = ring_next_sof();
    done = ring_frame(s, dgs, pre, post, 20);
    void'(ring_empty_frame(done + 50));
    ring_settle();
    frame_check_rx($sformatf("armed measurement with a RING commit, round %0d", round));
    ring_check_regs("after a RING commit in an armed measurement");
    ring_clear_status();
  end
  chk.note($sformatf("%0d RING commits by datagram", fmodel.ring_commits));
  frame_finish();
endtask

// Forwarding constants and tags written around a port job's grant

// One host-armed measurement whose last port job belongs to port k; a write
// of addr lands on the path in clock ref + offset when write is set. Returns
// the completion clock, taken from o_irq with IRQ_RX_DONE alone enabled.
task automatic ring_grant_run(bit reversed, int k, bit write, int offset, logic [11:0] addr,
                              logic [31:0] value, output longint unsigned ref_edge,
                              output longint unsigned done_clock);
  int pre[4];
  int post[4];
  longint unsigned s;
  longint unsigned rise;
  longint unsigned path_edge;
  odc_datagram_t none[$];
  foreach (pre[j]) begin
    pre[j]  = 0;
    post[j] = 0;
  end
  for (int j = 1; j < NUM_PORTS; j++) begin
    if (reversed) pre[j] = 9 + 6 * j;
    else post[j] = (j == k) ? 220 : 30 + 8 * j;
  end
  frame_host_arm();
  s = ring_next_sof();
  void'(ring_frame(s, none, pre, post, 2));
  ref_edge = reversed ? s : s + longint'(post[k]);
  fork
    ring_irq_rise(s + 1, 400, rise);
    if (write) ring_write_at(ref_edge + longint'(offset), addr, value, "write around the grant");
  join
  done_clock = (rise > 2) ? rise - 2 : 0;
  chk.check(rise != 0, "o_irq rose for IRQ_RX_DONE");
  clk_rst.before_edge(frame_last_scheduled() + 4);
  if (tb_if.cycle < ref_edge + fmodel.JOB_MARGIN + 4)
    clk_rst.before_edge(ref_edge + fmodel.JOB_MARGIN + 4);
  frame_apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_RX_DONE, path_edge);
  fmodel.host_clear_irq(path_edge, 32'(1) << IRQ_RX_DONE);
endtask

// A write of FWDk, RFWDk or FWD_SPEED from two clocks before a port job's
// grant to after its last result. The grant does not show at the ports, so
// it is taken from the completion clock D: the four-operation job is
// granted in clock D - 6, and the write must count exactly when it is on
// the path in clock D - 7 or earlier.
task automatic ring_grant();
  longint unsigned path_edge;
  int kinds;
  ring_setup();
  kinds = 0;
  frame_apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_RX_DONE, path_edge);
  for (int kind = 0; kind < 4; kind++) begin
    bit reversed;
    bit tag_kind;
    int k;
    logic [11:0] addr;
    logic [31:0] old_value;
    logic [31:0] new_value;
    longint unsigned ref_edge;
    longint unsigned done_clock;
    int grant_offset;
    bit seen_new;
    bit seen_old;
    string name;
    reversed = kind >= 2;
    tag_kind = kind % 2 == 1;
    if (!LOOP_DIFF_EN || NUM_PORTS < 2 || (reversed && !RING_EN) || (tag_kind && !GBE_EN)) continue;
    kinds++;
    k = NUM_PORTS - 1;
    ring_orient(reversed ? ring_ports() : 3'b000);
    gbe_write_fwd_speed(32'h0);
    if (tag_kind) begin
      addr = REG_FWD_SPEED;
      old_value = 32'h0;
      new_value = 32'(1) << ((reversed ? 8 : 0) + 2 * k - 2);
      name = reversed ? "reversed tag" : "forward tag";
    end else if (reversed) begin
      addr = REG_RFWD1 + 12'(4 * (k - 1));
      old_value = fmodel.ring.rfwd[k];
      new_value = old_value + 32'h0001_2345;
      name = "RFWD";
    end else begin
      addr = REG_FWD1 + 12'(4 * (k - 1));
      old_value = fmodel.fwd[k];
      new_value = old_value + 32'h0002_3456;
      name = "FWD";
    end

    // Find the grant without a write
    ring_grant_run(reversed, k, 1'b0, 0, addr, 0, ref_edge, done_clock);
    frame_check_rx({name, " without a write"});
    grant_offset = int'(done_clock) - 6 - int'(ref_edge);
    chk.note(
        $sformatf(
        "%s of port %0d: job granted %0d clocks after the reference clock", name, k, grant_offset));
    // With the sequencer otherwise idle the grant follows the request clock
    // of the Port receive latches section: the clock after the capture, or
    // after the frame job's last result at E + 8 for captures taken at E,
    // and the reversed ports wait for each other in round-robin order
    chk.check_eq({name, ": grant clock after the reference clock, from the request rule"},
                 grant_offset, reversed ? 10 + 4 * (k - 1) : 2);
    if (done_clock == 0 || grant_offset < 2 || grant_offset > SEQ_BUDGET) begin
      chk.check(1'b0, $sformatf("%s: no grant within the budget, %0d clocks", name, grant_offset));
      continue;
    end
    seen_new = 1'b0;
    seen_old = 1'b0;
    for (int offset = grant_offset - 2; offset <= grant_offset + 6; offset++) begin
      longint unsigned w;
      longint unsigned grant;
      bit uses_new;
      ring_grant_run(reversed, k, 1'b1, offset, addr, new_value, ref_edge, done_clock);
      w = ref_edge + longint'(offset);
      grant = done_clock - 6;
      if (done_clock == 0) continue;
      chk.check_eq({name, ": the write does not move the grant"}, grant,
                   ref_edge + longint'(grant_offset));
      uses_new = w + 1 <= grant;
      chk.note($sformatf(
               "%s written in clock %0d, job granted in clock %0d: %s value",
               name,
               w,
               grant,
               uses_new ? "new" : "old"
               ));
      if (uses_new) seen_new = 1'b1;
      else seen_old = 1'b1;
      if (tag_kind)
        fmodel.regrant(
            k, reversed ? fmodel.ring.rfwd[k] : fmodel.fwd[k],
            uses_new ? new_value[(reversed?8 : 0)+2*k-2+:2] : old_value[(reversed?8 : 0)+2*k-2+:2]);
      else fmodel.regrant(k, uses_new ? new_value : old_value, 2'b00);
      frame_check_rx($sformatf("%s written %0d clocks after the grant", name, int'(w - grant)));

      // Put the old value back, in the block and in the model
      frame_apb_write(addr, old_value, path_edge);
      frame_check_reg($sformatf("%s after it was put back", name), addr);
      ring_clear_status();
      frame_apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_RX_DONE, path_edge);
    end
    chk.check(seen_new && seen_old, {name, ": writes fell on both sides of the grant"});
  end
  chk.note($sformatf("%0d kinds of write tried", kinds));
  frame_finish();
endtask

// Circulating marks against both orientations

task automatic ring_circ();
  logic [3:1] ports;
  bit orient;
  ring_setup();
  ports  = ring_ports();
  orient = 1'b0;
  frame_write_delay(32'h0000_0300);
  for (int round = 0; round < 16; round++) begin
    bit mark;
    bit four_byte;
    bit want;
    longint unsigned done;
    logic [31:0] data;
    if (round % 4 == 0) begin
      orient = (round / 4) % 2 == 1;
      ring_orient(orient ? ports : 3'b000, 32'h0000_0300 + 32'(round));
    end
    mark = round[0];
    four_byte = round[1];
    want = RING_EN && (mark != (orient && ports != '0));
    chk.note($sformatf(
             "round %0d: %s frame, orientation %03b, %s reference write%s",
             round,
             mark ? "marked" : "unmarked",
             fmodel.ring.rev_active_at(
                 tb_if.cycle
             ),
             four_byte ? "4-byte" : "8-byte",
             want ? ", difference dropped" : ""
             ));
    done = ring_ref_frame(ring_next_sof(), mark, four_byte);
    if (round % 2 == 0) begin
      ring_read_at(done, REG_DG_STATUS, data, "DG_STATUS in the frame-end clock");
      chk.check_eq("CIRC not yet set in the frame-end clock", data[9], 1'b0);
    end else begin
      ring_check_at(done + 1, REG_DG_STATUS, "DG_STATUS in the clock after the frame end");
    end
    ring_settle();
    frame_check_dg($sformatf("circ round %0d", round));
    chk.check_eq("model: CIRC", fmodel.dg_status[9], want);
    ring_clear_status();
  end

  // Frames that make no difference never check the mark
  begin
    odc_datagram_t dgs[$];
    int zero[4] = '{0, 0, 0, 0};
    longint unsigned done;
    ts_t comp;
    chk.note("wrong marks on a frame without a reference write, a partial one and a bad one");
    done = ring_frame(ring_next_sof(), dgs, zero, zero, 8);
    frame_put_circ(done, !orient);
    comp = frame_predict_comp(ring_next_sof(), 5'd4);
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8], 3, 4));
    done = ring_frame(ring_next_sof(), dgs, zero, zero, 10, 1'b1, 5'd4);
    frame_put_circ(done, !orient);
    dgs.delete();
    comp = frame_predict_comp(ring_next_sof(), 5'd5);
    dgs.push_back(frame_dg_write(REG_SYSTIME_LO, comp[71:8], 8, 4));
    done = ring_frame(ring_next_sof(), dgs, zero, zero, 14, 1'b0, 5'd5);
    frame_put_circ(done, !orient);
    ring_settle();
    frame_check_dg("wrong marks without a difference");
    chk.check_eq("model: no CIRC without a difference", fmodel.dg_status[9], 1'b0);
  end
  chk.note($sformatf("%0d differences dropped for CIRC", fmodel.ring.circ_drops));
  frame_finish();
endtask

// Link status

// LINK, CHANGED and IRQ_LINK to the clock, changes on several ports in one
// clock, clears meeting a change, and the first clock after reset
task automatic ring_link();
  logic [3:0] level;
  logic [3:0] built;
  longint unsigned path_edge;
  ring_setup();
  built = RING_EN ? 4'((1 << NUM_PORTS) - 1) : 4'h0;
  frame_apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_LINK, path_edge);
  level = 4'hF;
  for (int round = 0; round < 16; round++) begin
    logic [3:0] flip;
    longint unsigned c;
    bit raised;
    case (round % 8)
      0, 1, 2, 3: flip = 4'(1) << (round % 4);
      4: flip = 4'b0101;
      5: flip = 4'b1111;
      6: flip = 4'b0010;
      default: flip = 4'b1000;
    endcase
    raised = (flip & built) != '0;
    c = tb_if.cycle + 20;
    level ^= flip;
    frame_put_link(c, level);
    chk.note($sformatf("round %0d: links %04b from clock %0d", round, level, c));
    fork
      begin
        clk_rst.before_edge(c + 2);
        chk.check_eq("o_irq two clocks after the change", tb_if.irq, 1'b0);
        clk_rst.before_edge(c + 3);
        chk.check_eq("o_irq three clocks after the change", tb_if.irq, raised);
      end
      ring_check_at(c + longint'(round % 4), REG_LINK, "LINK around the change");
    join
    ring_check_irq_link("after the change");

    // Clear CHANGED and IRQ_LINK, then read them again
    clk_rst.clocks(4);
    frame_apb_write(REG_LINK, 32'h0000_0F00, path_edge);
    frame_apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_LINK, path_edge);
    frame_check_reg("LINK after the clear", REG_LINK);
    ring_check_irq_link("after the clear");
  end

  // Clears in the clock of a change's set and two clocks after it
  for (int round = 0; round < 6; round++) begin
    longint unsigned c;
    c = tb_if.cycle + 20;
    level ^= 4'b0001;
    frame_put_link(c, level);
    case (round % 3)
      0: begin
        chk.note("CHANGED written with one in the clock in which the change sets it");
        ring_write_at(c + 1, REG_LINK, 32'h0000_0F00, "LINK clear");
        ring_write_at(c + 4, REG_IRQ_STATUS, 32'(1) << IRQ_LINK, "IRQ_LINK clear");
        ring_check_at(c + 8, REG_LINK, "LINK after a clear in the set clock");
      end
      1: begin
        chk.note("CHANGED written with one in the clock of the change");
        ring_write_at(c, REG_LINK, 32'h0000_0F00, "LINK clear");
        ring_check_at(c + 3, REG_LINK, "LINK after a clear in the change clock");
        ring_write_at(c + 1 + 5, REG_IRQ_STATUS, 32'(1) << IRQ_LINK, "IRQ_LINK clear");
      end
      default: begin
        chk.note("IRQ_LINK written with one in its event clock, CHANGED after its set");
        ring_write_at(c + 1, REG_IRQ_STATUS, 32'(1) << IRQ_LINK,
                      "IRQ_LINK clear in its event clock");
        ring_write_at(c + 4, REG_LINK, 32'h0000_0F00, "LINK clear");
        ring_check_at(c + 7, REG_LINK, "LINK after the clear");
      end
    endcase
    ring_check_irq_link($sformatf("clear case %0d", round));
    frame_apb_write(REG_LINK, 32'h0000_0F00, path_edge);
    frame_apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_LINK, path_edge);
  end
  frame_finish();

  // The first clock after reset only records the levels, a change in the
  // second one counts
  chk.note("reset with links 0110, an access in the first clock after it");
  frame_setup(4'b0110);
  ring_check_at(frame_reset_edge + 1, REG_LINK, "LINK read set up in the first clock after reset");
  frame_put_link(frame_reset_edge + 6, 4'b0111);
  frame_put_link(frame_reset_edge + 12, 4'b1111);
  ring_check_at(frame_reset_edge + 8, REG_LINK, "LINK after a change in the sixth clock");
  clk_rst.clocks(20);
  ring_check_regs("after reset with the links down");
  ring_check_irq_link("after reset with the links down");
  frame_finish();
endtask

// Stale delay

// Datagram reads that alternate between DG_STATUS byte 2 (DELAY_STALE), RING
// byte 1 (REV_ACTIVE) and LINK byte 1 (CHANGED), so that every strobe reads
// its group on the path, two clocks after the strobe
function automatic void ring_read_burst(longint unsigned first, int count, int phase = 0);
  logic [11:0] addrs[4];
  addrs = '{REG_DG_STATUS + 12'h2, REG_RING + 12'h1, REG_DG_STATUS + 12'h2, REG_LINK + 12'h1};
  for (int i = 0; i < count; i++) begin
    odc_slot_t slot;
    slot = '{
        at: 0,
        frame_end: 1'b0,
        ok: 1'b0,
        addr: addrs[(i+phase)%4],
        rd: 1'b1,
        wr: 1'b0,
        wdata: 8'h00
    };
    frame_put_slot(first + longint'(i), slot);
  end
endfunction

// A port-0 link change in clock c and datagram reads around its flag
task automatic ring_stale_event(int phase, string what);
  longint unsigned s;
  longint unsigned c;
  odc_datagram_t none[$];
  int zero[4] = '{0, 0, 0, 0};
  s = ring_next_sof();
  void'(ring_frame(s, none, zero, zero, 10));
  c = s + 80;
  frame_link_level_flip(c, 4'b0001);
  ring_read_burst(c - 3, 8, phase);
  chk.note($sformatf("%s: port-0 link change in clock %0d", what, c));
  ring_settle();
  frame_check_reg({what, " DG_STATUS"}, REG_DG_STATUS);
endtask

// Flip link bits from an edge on, relative to the level then scheduled
function automatic void frame_link_level_flip(longint unsigned at_edge, logic [3:0] flip);
  logic [3:0] level;
  level = frame_link_level;
  foreach (flink[e]) if (e <= at_edge) level = flink[e];
  frame_put_link(at_edge, level ^ flip);
endfunction

// A host DELAY write on the path in clock w with a link event in clock
// w - lead, and datagram reads of the flag from clock w + 1 on
task automatic ring_stale_meet(int lead, string what);
  longint unsigned s;
  longint unsigned w;
  odc_datagram_t none[$];
  int zero[4] = '{0, 0, 0, 0};
  s = ring_next_sof();
  void'(ring_frame(s, none, zero, zero, 10));
  w = s + 90;
  frame_link_level_flip(w - longint'(lead), 4'b0001);
  ring_read_burst(w - 1, 6);
  chk.note($sformatf("%s: DELAY written in clock %0d, link event %0d clocks before", what, w, lead
           ));
  ring_write_at(w, REG_DELAY, fmodel.delay, "DELAY");
  fmodel.host_write_delay(w, fmodel.delay);
  ring_settle();
  frame_check_reg({what, " DG_STATUS"}, REG_DG_STATUS);
endtask

// Frame with a DELAY commit, a datagram arm before it when arm is set
function automatic longint unsigned ring_commit_frame(longint unsigned s, logic [31:0] value,
                                                      bit arm);
  odc_datagram_t dgs[$];
  int zero[4] = '{0, 0, 0, 0};
  if (arm) dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 2));
  dgs.push_back(frame_dg_write(REG_DELAY, 64'(value), 4, 5));
  return ring_frame(s, dgs, zero, zero, 12);
endfunction

// The stale flag: events remembered only after the first DELAY write, its
// set clock, drops with OLD_DELAY, and every clearing rule
task automatic ring_stale();
  logic [3:1] ports;
  longint unsigned done;
  logic [31:0] data;
  ring_setup();
  ports = ring_ports();

  chk.note("no DELAY written yet: link changes and a reversal are not remembered");
  frame_put_link(tb_if.cycle + 20, 4'b1110);
  frame_put_link(tb_if.cycle + 30, 4'b1111);
  ring_write_rev(ports & 3'b001);
  void'(ring_empty_frame(ring_next_sof()));
  ring_settle();
  frame_check_reg("DG_STATUS before the first DELAY write", REG_DG_STATUS);
  void'(ring_ref_frame(ring_next_sof(), (ports & 3'b001) != '0));
  ring_settle();
  frame_check_dg("difference before the first DELAY write");

  chk.note("first DELAY write, then port-0 link changes set the flag");
  frame_write_delay(32'h0000_0500);
  ring_stale_event(0, "first event");
  frame_write_delay(32'h0000_0500);
  ring_stale_event(1, "second event");
  done = ring_ref_frame(ring_next_sof(), (ports & 3'b001) != '0);
  ring_read_at(done, REG_DG_STATUS, data, "DG_STATUS in the frame-end clock");
  chk.check_eq("OLD_DELAY not yet set in the frame-end clock", data[10], 1'b0);
  ring_check_at(done + 3, REG_DG_STATUS, "DG_STATUS after the frame end");
  ring_settle();
  frame_check_dg("difference with a stale DELAY");
  chk.check_eq("model: OLD_DELAY", fmodel.dg_status[10], RING_EN);
  ring_clear_status();

  chk.note("host DELAY writes against events in their clock and the clocks before");
  ring_stale_meet(0, "event in the write clock");
  ring_stale_meet(1, "event one clock before the write");
  ring_stale_meet(2, "event two clocks before the write");
  ring_stale_meet(5, "event five clocks before the write");
  ring_stale_event(2, "event with the flag clear");

  chk.note("datagram DELAY commits: no arm, an arm in the same frame, a later frame");
  void'(ring_commit_frame(ring_next_sof(), 32'h0000_0510, 1'b0));
  ring_settle();
  frame_check_reg("DG_STATUS after a commit without an arm", REG_DG_STATUS);
  void'(ring_commit_frame(ring_next_sof(), 32'h0000_0520, 1'b1));
  ring_settle();
  frame_check_reg("DG_STATUS after a commit from the frame of the arm", REG_DG_STATUS);
  done = ring_commit_frame(ring_next_sof(), 32'h0000_0530, 1'b0);
  ring_read_setup(done, done + 1, REG_DG_STATUS, "DG_STATUS before the clearing commit");
  ring_read_setup(done + 3, done + 4, REG_DG_STATUS, "DG_STATUS after the clearing commit");
  ring_settle();
  frame_check_dg("after the clearing commit");

  chk.note("a reversed port's link change is an event, a forward port's is not");
  if (NUM_PORTS > 2) begin
    frame_link_level_flip(tb_if.cycle + 20, 4'b0100);
    ring_settle();
    frame_check_reg("DG_STATUS after a forward port's link change", REG_DG_STATUS);
  end
  frame_link_level_flip(tb_if.cycle + 20, 4'b0010);
  ring_settle();
  frame_check_reg("DG_STATUS after a reversed port's link change", REG_DG_STATUS);
  frame_write_delay(32'h0000_0540);

  chk.note("a measurement that starts in the clock of the event does not count");
  ring_write_rev(ports & 3'b011);
  frame_host_arm();
  void'(ring_empty_frame(ring_next_sof()));
  ring_settle();
  void'(ring_commit_frame(ring_next_sof(), 32'h0000_0550, 1'b0));
  ring_settle();
  frame_check_reg("DG_STATUS after an arm in the clock of the event", REG_DG_STATUS);
  begin
    odc_datagram_t dgs[$];
    int zero[4] = '{0, 0, 0, 0};
    longint unsigned s;
    longint unsigned arm_byte;
    s = ring_next_sof();
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 3));
    void'(ring_frame(s, dgs, zero, zero, 8));
    arm_byte = s + 42 + 128;
    chk.note("a datagram arm that reaches the latches in the clock of a link event");
    frame_link_level_flip(arm_byte + 2, 4'b0001);
    ring_settle();
    void'(ring_commit_frame(ring_next_sof(), 32'h0000_0560, 1'b0));
    ring_settle();
    frame_check_reg("DG_STATUS after an arm in the clock of a link event", REG_DG_STATUS);
  end
  chk.note("an arm after the event and a commit from a later frame clear it");
  void'(ring_commit_frame(ring_next_sof(), 32'h0000_0570, 1'b1));
  void'(ring_commit_frame(ring_next_sof(), 32'h0000_0580, 1'b0));
  ring_settle();
  frame_check_reg("DG_STATUS after the arm and the later commit", REG_DG_STATUS);

  chk.note("the flag is read as it is in the frame-end clock");
  for (int lead = 1; lead <= 3; lead++) begin
    longint unsigned s;
    ring_clear_status();
    frame_write_delay(32'h0000_0590);
    s = ring_next_sof();
    done = ring_ref_frame(s, fmodel.ring.rev_active_at(s) != '0);
    frame_link_level_flip(done - longint'(lead), 4'b0001);
    ring_settle();
    frame_check_dg($sformatf("event %0d clocks before the frame end", lead));
  end
  chk.note($sformatf("%0d differences dropped for OLD_DELAY", fmodel.ring.old_delay_drops));
  frame_finish();
endtask

// Speed record of reversed ports

task automatic ring_speed();
  logic [3:1] ports;
  logic [3:1] rev;
  int pre[4];
  ring_setup();
  ports = ring_ports();
  rev   = ports & 3'b001;
  ring_write_rev(rev);
  foreach (pre[k]) pre[k] = 0;
  for (int k = 1; k < MAX_PORTS; k++) pre[k] = rev[k] ? 12 + k : 0;

  chk.note("reversed port 1 at 1 Gb/s when DELAY is written");
  void'(ring_ref_frame_pre(ring_next_sof(), rev != '0, 1'b0, pre, 1'b0, 3'b111, 5'd3));
  ring_settle();
  frame_write_delay(32'h0000_0600);
  ring_clear_status();
  for (int round = 0; round < 8; round++) begin
    logic [3:1] gbek;
    int post;
    longint unsigned s;
    longint unsigned done;
    case (round)
      0, 1: gbek = 3'b111;
      2, 3: gbek = 3'b110;
      4: gbek = 3'b000;
      5: gbek = 3'b011;
      default: gbek = 3'b001;
    endcase
    s = ring_next_sof();
    done = ring_ref_frame_pre(s, rev != '0, round[0], pre, 1'b0, gbek, 5'($urandom_range(15)));

    // A forward port returns at its own speed, which the record ignores
    if (NUM_PORTS > 2) frame_put_sof(2, s + 20, 5'd4, gbek[2]);
    chk.note($sformatf(
             "round %0d: port 1 at %s, port 2 at %s",
             round,
             gbek[1] ? "1 Gb/s" : "100 Mb/s",
             gbek[2] ? "1 Gb/s" : "100 Mb/s"
             ));
    ring_settle();
    frame_check_dg($sformatf("speed round %0d", round));
    ring_clear_status();
  end

  chk.note("an arm and a new DELAY at 100 Mb/s take the differences back");
  pre[1] = rev[1] ? 30 : 0;
  frame_host_arm();
  void'(ring_ref_frame_pre(ring_next_sof(), rev != '0, 1'b0, pre, 1'b0, 3'b000, 5'd7));
  ring_settle();
  frame_write_delay(32'h0000_0680);
  for (int round = 0; round < 2; round++) begin
    void'(ring_ref_frame_pre(ring_next_sof(), rev != '0, 1'b0, pre, 1'b0, 3'b000, 5'd8));
    ring_settle();
    frame_check_dg($sformatf("after the new DELAY, round %0d", round));
  end
  frame_check_rx("measurement at 100 Mb/s");
  chk.note($sformatf("%0d differences dropped for SPEED", fmodel.speed_drops));
  frame_finish();
endtask

// Several reasons to drop one difference, each bit in the frame-end clock

task automatic ring_drops();
  logic [3:1] ports;
  logic [3:1] rev;
  int pre[4];
  ring_setup();
  ports = ring_ports();
  rev   = ports & 3'b001;
  ring_write_rev(rev);
  foreach (pre[k]) pre[k] = (k >= 1 && rev[k]) ? 16 : 0;
  void'(ring_ref_frame_pre(ring_next_sof(), rev != '0, 1'b0, pre, 1'b0, 3'b001, 5'd3));
  ring_settle();
  frame_write_delay(32'h0000_0700);
  ring_clear_status();

  for (int round = 0; round < 4; round++) begin
    longint unsigned s;
    longint unsigned done;
    logic [31:0] data;

    // A port-0 link change makes DELAY stale, and the frame is unmarked
    frame_link_level_flip(tb_if.cycle + 10, 4'b0001);
    clk_rst.clocks(20);
    s = ring_next_sof();
    chk.note($sformatf(
             "round %0d: reversed port 1 at 100 Mb/s, stale DELAY, unmarked frame%s",
             round,
             round == 1 ? ", a step in the frame" :
                       round == 2 ? ", a frame end three clocks after its start" : ""
             ));
    if (round == 2) begin
      // Good end three clocks after the start of frame, with a 4-byte write
      ts_t comp;
      frame_spacing_asserts_off();
      frame_put_sof(1, s - 16, 5'd2, 1'b0);
      frame_put_sof(0, s, 5'd6, 1'b0);
      comp = frame_predict_comp(s, 5'd6);
      for (int i = 0; i < 4; i++)
      frame_put_slot(s + 1 + longint'(i),
                     '{
                         at: 0,
                         frame_end: 1'b0,
                         ok: 1'b0,
                         addr: REG_SYSTIME_LO + 12'(i),
                         rd: 1'b0,
                         wr: 1'b1,
                         wdata: comp[8*i+8+:8]
                     });
      done = s + 4;
      frame_put_slot(
          done,
          '{at: 0, frame_end: 1'b1, ok: 1'b1, addr: 12'h0, rd: 1'b0, wr: 1'b0, wdata: 8'h0});
      frame_put_circ(done, 1'b0);
    end else begin
      done = ring_ref_frame_pre(s, 1'b0, round[0], pre, 1'b0, 3'b000, 5'($urandom_range(15)));
    end
    if (round == 1) begin
      clk_rst.before_edge(s + 20);
      frame_host_step(64'd40);
    end
    if (round % 2 == 0) begin
      ring_read_at(done, REG_DG_STATUS, data, "DG_STATUS in the frame-end clock");
      chk.check_eq("no drop bit yet in the frame-end clock", data[10:8], 3'b000);
    end else begin
      ring_check_at(done + 1, REG_DG_STATUS, "DG_STATUS in the clock after the frame end");
    end
    ring_settle();
    frame_check_dg($sformatf("drops round %0d", round));
    ring_clear_status();
    frame_write_delay(32'h0000_0700);
    ring_clear_status();
  end
  frame_finish();
endtask

// Reset in mid-traffic

// Reset among the bytes of a frame that carries a RING write, with reversed
// ports, a stale DELAY and changed links, then an access in the first clock
// after reset
task automatic ring_reset();
  logic [3:1] ports;
  ring_setup();
  ports = ring_ports();
  for (int round = 0; round < 4; round++) begin
    odc_datagram_t dgs[$];
    odc_slot_t slots[$];
    odc_fpu fpu;
    int pre[4];
    int zero[4] = '{0, 0, 0, 0};
    longint unsigned at;
    longint unsigned done;
    longint unsigned reset_edge;
    longint unsigned release_edge;
    int hold;

    // Orientation in force, a stale DELAY and a changed link
    ring_orient(ports);
    frame_link_level_flip(tb_if.cycle + 10, 4'b0001);
    ring_settle();
    ring_check_regs($sformatf("round %0d before reset", round));

    // Frame with reversed ports, a RING write, a DELAY write and an arm
    fpu = new(42, 1'b0);
    foreach (pre[k]) pre[k] = (k >= 1) ? 5 + 9 * k : 0;
    at = ring_next_sof();
    dgs.push_back(frame_dg_write(REG_RING, 64'h0, 1, 1));
    dgs.push_back(frame_dg_write(REG_DELAY, 64'h0000_9999, 4, 2));
    dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 6));
    dgs.push_back(frame_dg_read(REG_RING, 4, 7));
    fpu.build(dgs, 14, 1'b1, slots);
    for (int k = 1; k < MAX_PORTS; k++) frame_put_sof(k, at - longint'(pre[k]), 5'(k), 1'b0);
    frame_put_sof(0, at, 5'($urandom_range(15)), 1'b0);
    foreach (slots[i]) frame_put_slot(at + longint'(slots[i].at), slots[i]);
    done = at + longint'(slots[$].at);
    reset_edge = at + longint'(slots[slots.size()-3].at);
    hold = 1 + round;
    release_edge = reset_edge + longint'(hold);

    // Links that change in reset are only recorded after it
    frame_put_link(reset_edge, 4'b1010);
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
    foreach (fcirc[e]) if (e >= release_edge && e < done + 2) fcirc.delete(e);

    // An access in the first clock after reset
    case (round % 3)
      0:
      ring_check_at(release_edge + 1, REG_LINK, "LINK read set up in the first clock after reset");
      1:
      ring_check_at(release_edge + 1, REG_RING, "RING read set up in the first clock after reset");
      default:
      ring_write_at(release_edge + 1, REG_RING, {28'h0, ports, 1'b0},
                    "RING write set up in the first clock after reset");
    endcase

    // A reversed port sees the next frame first; only a written REV reverses it
    at = tb_if.cycle + 60;
    for (int k = 1; k < MAX_PORTS; k++) begin
      frame_put_sof(k, at - 20 - longint'(k), 5'(k + 3), 1'b0);
      frame_put_sof(k, at + 30 + longint'(k), 5'(k + 6), 1'b0);
    end
    frame_host_arm();
    done = ring_frame(at, dgs, zero, zero, 4);
    void'(ring_empty_frame(done + 50));
    ring_settle();
    frame_check_rx($sformatf("round %0d after reset", round));
    ring_check_regs($sformatf("round %0d after reset", round));
    frame_check_dg($sformatf("round %0d after reset", round));
    ring_check_irq_link($sformatf("round %0d after reset", round));
    ring_clear_status();
    frame_put_link(tb_if.cycle + 10, 4'b1111);
    ring_settle();
    ring_clear_status();
  end
  frame_finish();
endtask

// Orientation taken while a measurement waits

// RING in clock x of one run, with REV new from the clock after the write in
// clock w and REV_ACTIVE new from the clock after the port-0 start of frame in
// clock take
function automatic logic [31:0] ring_take_expect(longint unsigned x, longint unsigned w,
                                                 longint unsigned take, logic [3:1] from,
                                                 logic [3:1] to);
  logic [31:0] value;
  value = '0;
  if (!RING_EN) return value;
  value[3:1]  = ((x > w) ? to : from) & ring_ports();
  value[11:9] = ((x > take) ? to : from) & ring_ports();
  return value;
endfunction

// Hold the model's RING of the clocks read to the expectation above, so that
// a read compared with the model is compared with the specification too
function automatic void ring_take_model(longint unsigned reads[$], longint unsigned w,
                                        longint unsigned take, logic [3:1] from, logic [3:1] to);
  foreach (reads[i]) begin
    string label;
    logic [31:0] expected;
    label = $sformatf("model: RING in clock %0d, written in %0d, taken in %0d", reads[i], w, take);
    expected = ring_take_expect(reads[i], w, take, from, to);
    chk.check_eq(label, fmodel.ring.ring_word(reads[i]), expected);
  end
endfunction

// Datagram reads of RING byte 0 (REV) and byte 1 (REV_ACTIVE) between reads
// of other groups, each on the path two clocks after its strobe. They take
// the path in clock w - 1 and in every clock from w + 1 to w + 6, which leaves
// clock w free for a host write.
function automatic void ring_take_burst(longint unsigned w, int phase,
                                        ref longint unsigned reads[$]);
  logic [11:0] addrs[4];
  int offsets[7];
  addrs   = '{REG_RING, REG_LINK + 12'h1, REG_RING + 12'h1, REG_DG_STATUS + 12'h2};
  offsets = '{-3, -1, 0, 1, 2, 3, 4};
  foreach (offsets[i]) begin
    odc_slot_t slot;
    logic [11:0] addr;
    addr = addrs[(i+phase)%4];
    slot = '{at: 0, frame_end: 1'b0, ok: 1'b0, addr: addr, rd: 1'b1, wr: 1'b0, wdata: 8'h00};
    frame_put_slot(w + longint'(offsets[i]), slot);
    if (addr[11:2] == REG_RING[11:2]) reads.push_back(w + longint'(offsets[i]) + 2);
  end
endfunction

// Ports that a measurement of a frame opened in orientation active keeps
// before the next port-0 start of frame. Every built forward port sees a start
// of frame after the port-0 one, and of the reversed ports only port 1 has one
// in its window.
function automatic logic [3:0] ring_take_valid(logic [3:1] active);
  logic [3:0] valid;
  valid = 4'b0001;
  for (int k = 1; k < NUM_PORTS; k++) valid[k] = !active[k] || k == 1;
  return valid;
endfunction

// Compare a measurement with the model, and the model with the ports and
// orientations that the specification gives
task automatic ring_take_check(string what, logic [3:0] valid, logic [3:1] rev, bit done);
  frame_check_rx(what);
  chk.check_eq({what, ": model VALID"}, fmodel.rx_valid, valid);
  chk.check_eq({what, ": model REV"}, fmodel.rx_rev & ring_ports(), rev & valid[3:1]);
  chk.check_eq({what, ": model DONE"}, fmodel.rx_done, done);
endtask

// One measurement that waits for ports 2 and 3 while RING changes from from
// to to. Where 0 writes RING in the middle of the measured frame, by host or
// by the frame's own datagram commit, where 1 by host in the clock of the
// measured port-0 start of frame, and where 2 by host in the clock before the
// port-0 start of frame of the measured frame. The port-0 start of frame
// after the write is in clock s1, and a second measurement of that frame shows
// the orientation it puts in force.
task automatic ring_take_run(int round, bit by_datagram, int where, logic [3:1] from,
                             logic [3:1] to);
  logic [3:1] ports;
  logic [3:1] old_active;
  logic [3:1] new_active;
  logic [3:0] built;
  longint unsigned s0;
  longint unsigned s1;
  longint unsigned w;
  longint unsigned done;
  longint unsigned reads[$];
  longint unsigned port_sof[4];
  odc_datagram_t dgs[$];
  odc_datagram_t none[$];
  int zero[4] = '{0, 0, 0, 0};
  int lead[2];
  bit dg_arm;
  bit late_arm;
  string what;
  ports = ring_ports();
  old_active = RING_EN ? from & ports : 3'b000;
  new_active = RING_EN ? to & ports : 3'b000;
  built = 4'((1 << NUM_PORTS) - 1);
  dg_arm = by_datagram && round % 4 >= 2;
  late_arm = !by_datagram && where == 0 && round >= 4;
  what = $sformatf(
      "%s write %0d, where %0d, RING %03b to %03b%s",
      by_datagram ? "datagram" : "host",
      round,
      where,
      from,
      to,
      late_arm ? ", armed after the write" : ""
  );

  // Put the first orientation in force, with DELAY written after it
  ring_orient(from);
  ring_clear_status();

  // Clocks of ports 2 and 3 relative to the write
  case (round % 4)
    0: lead = '{1, 40};
    1: lead = '{0, 1};
    2: lead = '{-1, 2};
    default: lead = '{2, 0};
  endcase

  // Schedule the measured frame, a port-1 start of frame in its window and the
  // starts of frame of every port after the port-0 one
  if (where != 2 && !dg_arm && !late_arm) frame_host_arm();
  s0 = ring_next_sof(60);
  frame_put_sof(1, s0 - 20, 5'($urandom_range(15)));
  case (where)
    0: begin
      if (by_datagram) begin
        dgs.push_back(frame_dg_write(REG_RING, 64'({to, 1'b0}), 1, 2));
        if (dg_arm) dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, 3));
        done = ring_frame(s0, dgs, zero, zero, 6);
        w = done + 2;
      end else begin
        done = ring_frame(s0, none, zero, zero, 10);
        w = s0 + 200;
        ring_take_burst(w, round, reads);

        // A datagram arm after the write converts the captures held before it
        if (late_arm)
          frame_put_slot(w + 20,
                         '{
                             at: 0,
                             frame_end: 1'b0,
                             ok: 1'b0,
                             addr: REG_RX_ARM,
                             rd: 1'b0,
                             wr: 1'b1,
                             wdata: 8'h01
                         });
      end
      port_sof[1] = s0 + 30;
      port_sof[2] = w + longint'(lead[0]);
      port_sof[3] = w + longint'(lead[1]);
    end
    1: begin
      done = ring_frame(s0, none, zero, zero, 2);
      w = s0;
      port_sof[1] = s0 + ((round % 2 == 0) ? 1 : 40);
      port_sof[2] = s0 + ((round % 2 == 0) ? 2 : 1);
      port_sof[3] = s0 + ((round % 2 == 0) ? 40 : 3);
    end
    default: begin
      done = ring_frame(s0, none, zero, zero, 2);
      for (int k = 1; k < MAX_PORTS; k++) port_sof[k] = s0 + 20 + longint'(k);
      s1 = s0 + 300;
      w  = s1 - 1;

      // Ports 2 and 3 again in the clock of the write and the clock before,
      // port 1 in the clock of the next port-0 start of frame
      frame_put_sof(2, w, 5'($urandom_range(15)));
      frame_put_sof(3, w - 1, 5'($urandom_range(15)));
      frame_put_sof(1, s1, 5'($urandom_range(15)));
      void'(ring_empty_frame(s1));
    end
  endcase
  for (int k = 1; k < MAX_PORTS; k++) frame_put_sof(k, port_sof[k], 5'($urandom_range(15)));
  chk.note($sformatf(
           "%s: port-0 start of frame in clock %0d, RING written in clock %0d, ports 1 to 3 in %0d %0d %0d",
           what,
           s0,
           w,
           port_sof[1],
           port_sof[2],
           port_sof[3]
           ));

  // Write RING and read it around the write
  if (by_datagram) begin
    if (round % 2 == 0) begin
      ring_read_setup(done, done + 1, REG_RING, {what, ": RING read before the commit"});
      reads.push_back(done + 1);
      ring_check_at(done + 4, REG_RING, {what, ": RING two clocks after the commit"});
      reads.push_back(done + 4);
    end else begin
      longint unsigned path;
      path = RING_EN ? done + 3 : done + 2;
      ring_read_setup(done + 1, path, REG_RING, {what, ": RING read set up before the commit"});
      reads.push_back(path);
    end
    if (RING_EN) begin
      chk.check_eq({what, ": model commit clock"}, fmodel.ring.rev_writes[$].edge_num, w);
      chk.check_eq({what, ": model commit value"}, fmodel.ring.rev_writes[$].value[3:1],
                   to & ports);
    end
  end else if (where == 2) begin
    // A host arm between the two starts of frame arms the frame of clock s1
    clk_rst.before_edge(s0 + 4);
    frame_host_arm();
    ring_check_at(w - 3, REG_RING, {what, ": RING three clocks before the write"});
    reads.push_back(w - 3);
    ring_write_at(w, REG_RING, {28'h0, to, 1'b0}, "RING");
    ring_check_at(w + 3, REG_RING, {what, ": RING in the clock after the start of frame"});
    reads.push_back(w + 3);
  end else begin
    ring_check_at(w - 3, REG_RING, {what, ": RING three clocks before the write"});
    reads.push_back(w - 3);
    ring_write_at(w, REG_RING, {28'h0, to, 1'b0}, "RING");
    if (where == 1) begin
      ring_check_at(w + 3, REG_RING, {what, ": RING three clocks after the write"});
      reads.push_back(w + 3);
    end
  end

  // The measured frame keeps the orientation of its own port-0 start of frame
  if (where != 2) begin
    logic [3:0] valid;
    ring_settle();
    valid = ring_take_valid(old_active);
    ring_take_check({what, ": measurement before the next port-0 start of frame"}, valid,
                    old_active, valid == built);

    // Arm again for the frame that takes the new orientation
    frame_host_arm();
    s1 = ring_next_sof(60);
    frame_put_sof(1, s1 - 20, 5'($urandom_range(15)));
    void'(ring_empty_frame(s1));
    case (round % 4)
      0: ring_check_at(s1 - 1, REG_RING, {what, ": RING in the clock before the start of frame"});
      1: ring_check_at(s1, REG_RING, {what, ": RING in the clock of the start of frame"});
      2: ring_check_at(s1 + 1, REG_RING, {what, ": RING in the clock after the start of frame"});
      default:
      ring_check_at(s1 + 2, REG_RING, {what, ": RING two clocks after the start of frame"});
    endcase
    reads.push_back(s1 + longint'(round % 4) - 1);
  end

  // Return every port after clock s1 too, which only a forward port takes
  for (int k = 1; k < MAX_PORTS; k++) begin
    frame_put_sof(k, s1 + 30 + 9 * longint'(k), 5'($urandom_range(15)));
  end
  void'(ring_empty_frame(ring_next_sof()));
  ring_settle();
  ring_take_check({what, ": measurement of the frame that takes the new orientation"}, built,
                  new_active, 1'b1);
  ring_take_model(reads, w, s1, from, to);
  ring_check_regs(what);
  frame_check_dg(what);
endtask

// RING written by host and by datagram while a measurement waits for ports
// 2 and 3, in both directions, around the clocks of both starts of frame
task automatic ring_take_effect();
  ring_setup();
  frame_write_delay(32'h0000_0400);
  for (int round = 0; round < 6; round++) begin
    logic [3:1] from;
    logic [3:1] flip;
    from = (round % 2 == 1) ? 3'b111 : 3'b000;
    flip = (round / 2 == 1) ? 3'b110 : 3'b111;
    ring_take_run(round, 1'b0, 0, from, from ^ flip);
    if (round < 4) ring_take_run(round, 1'b1, 0, from, from ^ flip);
  end
  for (int round = 0; round < 2; round++) begin
    logic [3:1] from;
    from = (round == 1) ? 3'b111 : 3'b000;
    ring_take_run(round, 1'b0, 1, from, ~from);
    ring_take_run(round, 1'b0, 2, from, ~from);
  end
  chk.note($sformatf(
           "%0d orientation changes, %0d reversed captures, %0d RING commits",
           fmodel.ring.rev_changes,
           fmodel.ring.reversed_captures,
           fmodel.ring_commits
           ));
  if (RING_EN && NUM_PORTS > 1) chk.check(fmodel.ring.rev_changes >= 12, "the runs changed it");
  frame_finish();
endtask

// Random frame traffic with ring events

task automatic ring_random();
  odc_fpu fpu100;
  odc_fpu fpu1000;
  logic [3:1] ports;
  longint unsigned at;
  int frames;
  bit fresh;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 300;
  ring_setup();
  ports   = ring_ports();
  fpu100  = new(42, 1'b1);
  fpu1000 = gbe_fpu();
  for (int k = 1; k < NUM_PORTS; k++) begin
    frame_write_fwd(k, $urandom_range(30000));
    ring_write_rfwd(k, $urandom_range(30000));
  end
  gbe_write_fwd_speed($urandom);
  frame_write_delay($urandom_range(100000));
  at = tb_if.cycle + 60;
  fresh = 1'b0;

  for (int f = 0; f < frames; f++) begin
    odc_datagram_t dgs[$];
    longint unsigned done;
    longint unsigned sof_edge;
    logic [3:1] rev;
    logic [3:1] gbek;
    logic [4:0] code;
    bit gbe;
    bit ok;
    bit mark;
    bit wrote_offset;
    int n_dg;
    int pos;
    ts_t comp;
    odc_fpu fpu;

    // Speeds kept for a few frames at a time
    gbe  = GBE_EN && ((f / 7) % 3 == 1);
    gbek = GBE_EN && ((f / 5) % 4 == 2) ? 3'($urandom) : 3'b000;
    code = 5'($urandom);
    fpu  = gbe ? fpu1000 : fpu100;
    if (!gbe) begin
      fpu.min_gap = ($urandom_range(3) == 0) ? 1 : 42;
      fpu.max_gap = fpu.min_gap + $urandom_range(20);
    end
    comp = frame_predict_comp(at, code, gbe);
    rev = fmodel.ring.rev_at(tb_if.cycle + 1);
    sof_edge = at;

    // Datagrams, with a RING write now and then
    n_dg = $urandom_range(4, 1);
    pos = 2;
    wrote_offset = 1'b0;
    for (int d = 0; d < n_dg; d++) begin
      case ($urandom_range(
          9
      ))
        0:
        dgs.push_back(frame_dg_read(
                      REG_SYSTIME_LO + 12'($urandom_range(3)), $urandom_range(5, 1), pos));
        1, 2, 3:
        dgs.push_back(frame_dg_write(
                      REG_SYSTIME_LO,
                      comp[71:8] + 64'($urandom_range(
                          4000
                      )) - 64'd2000,
                      ($urandom_range(
                          1
                      )) ? 8 : 4,
                      pos
                      ));
        4: dgs.push_back(frame_dg_write(REG_DELAY, 64'($urandom_range(60000)), 4, pos));
        5: begin
          if ($urandom_range(3) == 0) begin
            dgs.push_back(frame_dg_write(REG_OFFSET_LO, 64'($urandom_range(200000)), 8, pos));
            wrote_offset = 1'b1;
          end else begin
            dgs.push_back(frame_dg_read(REG_RING, 8, pos));
          end
        end
        6: dgs.push_back(frame_dg_write(REG_RX_ARM, 64'h1, 1, pos, 1'($urandom)));
        7: dgs.push_back(frame_dg_write(REG_RING, 64'($urandom), 1, pos));
        8: dgs.push_back(frame_dg_read(REG_DG_STATUS, 4, pos));
        default: dgs.push_back(frame_dg_read(REG_LINK, 4, pos));
      endcase
      pos += dgs[$].len + $urandom_range(3);
    end

    // Starts of frame on each port: before the port-0 edge for a port that
    // the frame crosses first, after it for one it comes back to. The first
    // frame after a RING write has none before it, because a forward port of
    // the frame before could take one as its late capture, whose grant the
    // reversed capture would then meet.
    for (int k = 1; k < MAX_PORTS; k++) begin
      int latest;
      latest = wrote_offset ? 30 : 2000;
      if ($urandom_range(3) == 0) continue;
      if (rev[k] && !fresh && $urandom_range(5) != 0)
        frame_put_sof(k, sof_edge - longint'($urandom_range(40, 1)), 5'($urandom), gbek[k]);
      else frame_put_sof(k, sof_edge + longint'($urandom_range(latest, 1)), 5'($urandom), gbek[k]);
    end

    ok = $urandom_range(5) != 0;
    done = frame_send(at, code, dgs, pos + 4, ok, fpu, gbe);
    fresh = 1'b0;
    foreach (dgs[d]) if (dgs[d].wr && dgs[d].addr == REG_RING) fresh = 1'b1;

    // The mark fits the orientation that this frame puts in force, and a
    // few frames carry the other one
    mark = (rev != '0);
    if ($urandom_range(7) == 0) mark = !mark;
    frame_put_circ(done, mark);

    // Link changes now and then, on any port
    if ($urandom_range(5) == 0)
      frame_link_level_flip(sof_edge + longint'($urandom_range(400, 1)), $urandom_range(7
                            ) == 0 ? 4'b0001 : 4'(1) << $urandom_range(3));
    at = done + 43 + $urandom_range(200);
    if (wrote_offset) at = done + SEQ_BUDGET + 60;
    begin
      longint unsigned last;
      last = frame_last_scheduled();
      if (at <= last + 45) at = last + 45 + $urandom_range(40);
    end
    if (f % 25 == 24) chk.note($sformatf("%0d frames queued", f + 1));

    // Now and then, between frames: compare, clear, write RING or DELAY
    if ($urandom_range(4) == 0) begin
      clk_rst.before_edge(frame_last_scheduled() + 2);
      case ($urandom_range(
          4
      ))
        0: frame_check_dg("random", 1'b0);
        1: frame_check_rx("random", 1'b0);
        2: ring_check_regs("random", 1'b0);
        3: begin
          ring_write_rev(3'($urandom));
          fresh = 1'b1;
        end
        default: frame_write_delay($urandom_range(100000));
      endcase
      if ($urandom_range(3) == 0) ring_clear_status();
      at = tb_if.cycle + 50 + $urandom_range(50);
    end
  end
  ring_settle();
  frame_check_dg("random end", 1'b0);
  frame_check_rx("random end", 1'b0);
  ring_check_regs("random end", 1'b0);
  ring_check_irq_link("random end");
  chk.note($sformatf("%0d orientation changes, %0d reversed captures, %0d RING commits",
                     fmodel.ring.rev_changes, fmodel.ring.reversed_captures, fmodel.ring_commits));
  chk.note($sformatf("%0d CIRC, %0d OLD_DELAY and %0d SPEED drops", fmodel.ring.circ_drops,
                     fmodel.ring.old_delay_drops, fmodel.speed_drops));
  chk.note($sformatf("%0d register reads left open by the model", frame_regs_open));
  frame_finish();
endtask

task automatic run_ring_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "ring_window": ring_window();
    "ring_orientation": ring_orientation();
    "ring_loop": ring_loop();
    "ring_dg_write": ring_dg_write();
    "ring_grant": ring_grant();
    "ring_circ": ring_circ();
    "ring_link": ring_link();
    "ring_stale": ring_stale();
    "ring_speed": ring_speed();
    "ring_drops": ring_drops();
    "ring_reset": ring_reset();
    "ring_take_effect": ring_take_effect();
    "ring_random": ring_random();
    default: found = 1'b0;
  endcase
endtask
