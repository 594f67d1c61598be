// Otley-DC shared definitions

package odc_pkg;

  // Time formats
  localparam int NS_W = 64;
  localparam int FRAC_W = 32;
  localparam int TS_FRAC_W = 8;
  localparam int TS_W = NS_W + TS_FRAC_W;
  localparam int TS32_W = 32 + TS_FRAC_W;
  localparam int TRIM_W = 32;

  typedef struct packed {
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } systime_t;

  // Timestamp: ns with an 8-bit fraction of 2^-8 ns
  typedef logic [TS_W-1:0] ts_t;

  // Staged load or step of one counter
  // The addend holds the load value or S, and the carry of its low word into
  // the upper word is kept apart.
  localparam int STAGE_CARRY_W = 2;

  typedef struct packed {
    logic                     land;
    logic                     load;
    logic [STAGE_CARRY_W-1:0] carry;
    logic [NS_W-1:0]          addend;
  } time_stage_t;

  // Tick increment and trim
  localparam logic [FRAC_W-1:0] NOMINAL_FRAC = 32'hE000_0000;
  localparam int TRIM_CLAMP_MAX = 4_026_531;

  // Phase and fine codes
  localparam int CODE_W = 4;
  localparam int SOF_CODE_W = 5;

  // Phase-code conversion, in 2^-8 ns
  localparam int TICK_TS = 480;
  localparam int FINE_STEP_TS = 30;
  localparam int HALF_STEP_TS = 15;

  // Gigabit phase-code conversion, in 2^-8 ns
  localparam int GBE_STEP_TS = 16;
  localparam int GBE_HALF_STEP_TS = 8;
  localparam int GBE_CODE_MAX = 29;

  // Fixed latencies, in clocks
  localparam int SOF_LATENCY = 3;
  localparam int SOF_LATENCY_GBE = 4;
  localparam int LATCH_LATENCY = 2;
  localparam int DG_RD_LATENCY = 4;

  // SYNC compare window and guard interval
  localparam int SYNC_WINDOW_NS_W = 20;
  localparam int SYNC_GUARD_NS = 256;
  localparam int SYNC_RECHECK_BIT = 18;

  // Sequencer byte-time budget, in clocks
  localparam int SEQ_BUDGET = 42;

  // Build limits
  localparam int MAX_PORTS = 4;
  localparam int MAX_LATCH = 2;
  localparam int NUM_LATCH_SLOTS = 2 * MAX_LATCH;

  // Version reported in the ID register
  localparam logic [7:0] ODC_VERSION = 8'h13;
  localparam logic [7:0] ODC_ID_MAGIC = 8'hDC;

  // Register byte offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] REG_SYSTIME_LO = 12'h020;
  localparam logic [11:0] REG_SYSTIME_HI = 12'h024;
  localparam logic [11:0] REG_SYSTIME_FRAC = 12'h028;
  localparam logic [11:0] REG_LOAD_LO = 12'h030;
  localparam logic [11:0] REG_LOAD_HI = 12'h034;
  localparam logic [11:0] REG_STEP_LO = 12'h038;
  localparam logic [11:0] REG_STEP_HI = 12'h03C;
  localparam logic [11:0] REG_TRIM = 12'h040;
  localparam logic [11:0] REG_DELAY = 12'h048;
  localparam logic [11:0] REG_TIME_DIFF = 12'h04C;
  localparam logic [11:0] REG_OFFSET_LO = 12'h050;
  localparam logic [11:0] REG_OFFSET_HI = 12'h054;
  localparam logic [11:0] REG_DG_STATUS = 12'h058;
  localparam logic [11:0] REG_DG_IGNORED = 12'h05C;
  localparam logic [11:0] REG_SERVO_STATUS = 12'h060;
  localparam logic [11:0] REG_HOST_TRIM = 12'h064;
  localparam logic [11:0] REG_SERVO_GAIN = 12'h068;
  localparam logic [11:0] REG_TRIM_CLAMP = 12'h06C;
  localparam logic [11:0] REG_SLEW_ACQ = 12'h070;
  localparam logic [11:0] REG_SLEW_TRACK = 12'h074;
  localparam logic [11:0] REG_LOCK_THRESH = 12'h078;
  localparam logic [11:0] REG_UNLOCK_THRESH = 12'h07C;
  localparam logic [11:0] REG_LOCK_COUNT = 12'h080;
  localparam logic [11:0] REG_REF_TIMEOUT = 12'h084;
  localparam logic [11:0] REG_FREERUN_INTERVAL = 12'h088;
  localparam logic [11:0] REG_PHASE_ALARM = 12'h08C;
  localparam logic [11:0] REG_FREQ_ALARM = 12'h090;
  localparam logic [11:0] REG_RX_ARM = 12'h100;
  localparam logic [11:0] REG_RX_STATUS = 12'h104;
  localparam logic [11:0] REG_RX0_LO = 12'h108;
  localparam logic [11:0] REG_RX0_HI = 12'h10C;
  localparam logic [11:0] REG_RX1 = 12'h110;
  localparam logic [11:0] REG_RX2 = 12'h114;
  localparam logic [11:0] REG_RX3 = 12'h118;
  localparam logic [11:0] REG_RX_FRAC = 12'h11C;
  localparam logic [11:0] REG_LOOP1 = 12'h120;
  localparam logic [11:0] REG_LOOP2 = 12'h124;
  localparam logic [11:0] REG_LOOP3 = 12'h128;
  localparam logic [11:0] REG_FWD1 = 12'h130;
  localparam logic [11:0] REG_FWD2 = 12'h134;
  localparam logic [11:0] REG_FWD3 = 12'h138;
  localparam logic [11:0] REG_FWD_SPEED = 12'h13C;
  localparam logic [11:0] REG_RFWD1 = 12'h140;
  localparam logic [11:0] REG_RFWD2 = 12'h144;
  localparam logic [11:0] REG_RFWD3 = 12'h148;
  localparam logic [11:0] REG_RING = 12'h14C;
  localparam logic [11:0] REG_LINK = 12'h150;
  localparam logic [11:0] REG_SYNC_CTRL = 12'h200;
  localparam logic [11:0] REG_SYNC_CMD = 12'h204;
  localparam logic [11:0] REG_SYNC_STATUS = 12'h208;
  localparam logic [11:0] REG_SYNC0_START_LO = 12'h210;
  localparam logic [11:0] REG_SYNC0_START_HI = 12'h214;
  localparam logic [11:0] REG_SYNC0_CYCLE = 12'h218;
  localparam logic [11:0] REG_SYNC0_WIDTH = 12'h21C;
  localparam logic [11:0] REG_SYNC1_SHIFT = 12'h220;
  localparam logic [11:0] REG_SYNC1_DIV = 12'h224;
  localparam logic [11:0] REG_SYNC0_NEXT_LO = 12'h228;
  localparam logic [11:0] REG_SYNC0_NEXT_HI = 12'h22C;
  localparam logic [11:0] REG_SYNC1_NEXT_LO = 12'h230;
  localparam logic [11:0] REG_SYNC1_NEXT_HI = 12'h234;
  localparam logic [11:0] REG_LATCH_CTRL = 12'h300;
  localparam logic [11:0] REG_LATCH_STATUS = 12'h304;
  localparam logic [11:0] REG_LATCH0_RISE_LO = 12'h310;
  localparam logic [11:0] REG_LATCH0_RISE_HI = 12'h314;
  localparam logic [11:0] REG_LATCH0_FALL_LO = 12'h318;
  localparam logic [11:0] REG_LATCH0_FALL_HI = 12'h31C;
  localparam logic [11:0] REG_LATCH1_RISE_LO = 12'h320;
  localparam logic [11:0] REG_LATCH1_RISE_HI = 12'h324;
  localparam logic [11:0] REG_LATCH1_FALL_LO = 12'h328;
  localparam logic [11:0] REG_LATCH1_FALL_HI = 12'h32C;
  localparam logic [11:0] REG_LATCH_FRAC = 12'h330;
  localparam logic [11:0] REG_PTP_CTRL = 12'h400;
  localparam logic [11:0] REG_PTP_TRIM = 12'h404;
  localparam logic [11:0] REG_PTP_TIME_LO = 12'h408;
  localparam logic [11:0] REG_PTP_TIME_HI = 12'h40C;
  localparam logic [11:0] REG_PTP_TIME_FRAC = 12'h410;
  localparam logic [11:0] REG_PTP_LOAD_LO = 12'h418;
  localparam logic [11:0] REG_PTP_LOAD_HI = 12'h41C;
  localparam logic [11:0] REG_PTP_STEP_LO = 12'h420;
  localparam logic [11:0] REG_PTP_STEP_HI = 12'h424;
  localparam logic [11:0] REG_PAIR_STATUS = 12'h440;
  localparam logic [11:0] REG_PAIR_ARM = 12'h444;
  localparam logic [11:0] REG_PAIR_SYS_LO = 12'h448;
  localparam logic [11:0] REG_PAIR_SYS_HI = 12'h44C;
  localparam logic [11:0] REG_PAIR_PTP_LO = 12'h450;
  localparam logic [11:0] REG_PAIR_PTP_HI = 12'h454;
  localparam logic [11:0] REG_PAIR_FRAC = 12'h458;

  // Groups of 8 bytes that hold one 64-bit register
  function automatic logic is_reg64(input logic [11:3] group);
    case ({group, 3'b000})
      REG_SYSTIME_LO,
      REG_LOAD_LO,
      REG_STEP_LO,
      REG_OFFSET_LO,
      REG_RX0_LO,
      REG_SYNC0_START_LO,
      REG_SYNC0_NEXT_LO,
      REG_SYNC1_NEXT_LO,
      REG_LATCH0_RISE_LO,
      REG_LATCH0_FALL_LO,
      REG_LATCH1_RISE_LO,
      REG_LATCH1_FALL_LO: is_reg64 = 1'b1;
      default: is_reg64 = 1'b0;
    endcase
  endfunction

  // Groups of the PTP domain, with their own staging and snapshot
  localparam logic [11:7] PTP_BLOCK = REG_PTP_CTRL[11:7];

  function automatic logic is_ptp_reg64(input logic [11:3] group);
    case ({group, 3'b000})
      REG_PTP_TIME_LO,
      REG_PTP_LOAD_LO,
      REG_PTP_STEP_LO,
      REG_PAIR_SYS_LO,
      REG_PAIR_PTP_LO: is_ptp_reg64 = 1'b1;
      default: is_ptp_reg64 = 1'b0;
    endcase
  endfunction

  // Register access on the shared path, one per clock
  // On a write, every byte of wdata whose wstrb bit is clear is zero, so a unit
  // may take wdata as written without masking it again.
  typedef struct packed {
    logic        rd;
    logic        wr;
    logic [11:2] addr;
    logic [63:0] wdata;
    logic [7:0]  wstrb;
    logic        dg;
  } reg_req_t;

  // Unit answer for the 8-byte group of the request address
  typedef struct packed {
    logic        hit;
    logic [63:0] rdata;
  } reg_rsp_t;

  // Register slaves on the shared path
  typedef enum logic [2:0] {
    SLV_TIMEBASE,
    SLV_DGRAM,
    SLV_PORT,
    SLV_SYNC,
    SLV_SERVO,
    SLV_LATCH,
    SLV_PTP
  } slave_e;
  localparam int NUM_SLAVES = 7;

  // Control register fields
  typedef struct packed {
    logic reference;
    logic servo_en;
  } ctrl_t;

  // Servo widths and timing, in clocks from the difference
  localparam int SERVO_W = 23;
  localparam int GAIN_W = 5;
  localparam int CLAMP_W = 22;
  localparam int LOCK_COUNT_W = 8;
  localparam int SERVO_LATENCY = 8;
  localparam int SERVO_SPACING = 6;
  localparam int FREERUN_MIN = 8;

  // Shift counts of one state, in the low bits of the command operand
  typedef struct packed {
    logic [SERVO_W-2*GAIN_W-1:0] unused;
    logic signed [GAIN_W-1:0]    gain_i;
    logic signed [GAIN_W-1:0]    gain_p;
  } servo_gains_t;

  // Command operand: the host trim for a move, the shift counts for an update
  typedef union packed {
    logic signed [SERVO_W-1:0] host_trim;
    servo_gains_t              gains;
  } servo_operand_t;

  // Servo update or free-run move
  // The servo reads operand, slew and clamp with valid only. The difference
  // stays put for two clocks from valid, and move until the trim is presented.
  typedef struct packed {
    logic                      valid;
    logic                      move;
    logic                      preset;
    logic                      flush;
    logic signed [31:0]        tdiff;
    servo_operand_t            operand;
    logic [SERVO_W-1:0]        slew;
    logic [CLAMP_W-1:0]        clamp;
  } servo_cmd_t;

  // Servo state seen by the monitor
  // check marks the clock after an update's trim is first presented.
  typedef struct packed {
    logic                      busy;
    logic                      check;
    logic signed [SERVO_W-1:0] trim;
  } servo_stat_t;

  // Interrupt sources
  typedef enum logic [4:0] {
    IRQ_SYNC0,
    IRQ_SYNC1,
    IRQ_SYNC_ERR,
    IRQ_SYNC_OVERRUN,
    IRQ_RX_DONE,
    IRQ_TIME_DIFF,
    IRQ_DG_ERR,
    IRQ_LATCH0,
    IRQ_LATCH1,
    IRQ_LATCH_OVERRUN,
    IRQ_LOCK,
    IRQ_PHASE_ALARM,
    IRQ_FREQ_ALARM,
    IRQ_REF_LOST,
    IRQ_STEP,
    IRQ_SPEED,
    IRQ_LINK,
    IRQ_PAIR
  } irq_e;
  localparam int NUM_IRQ = 18;

  // Time pair modes
  typedef enum logic {
    PAIR_NOW,
    PAIR_SYNC0
  } pair_mode_e;

  // Datagram pair arm, committed by a good frame end
  typedef struct packed {
    logic       valid;
    pair_mode_e mode;
  } pair_arm_t;

  // Clocks from the commit strobe of a datagram arm to the clock it acts in
  localparam int PAIR_DG_DELAY = 7;

  // Sequencer jobs, one source each
  typedef enum logic [3:0] {
    JOB_FRAME,
    JOB_PORT1,
    JOB_PORT2,
    JOB_PORT3,
    JOB_TDIFF,
    JOB_LATCH0,
    JOB_LATCH1,
    JOB_LATCH2,
    JOB_LATCH3,
    JOB_SYNC0,
    JOB_SYNC1
  } job_e;
  localparam int NUM_JOBS = 11;

  // Job operands, held by the source and captured at the grant
  // A LATCH job fills the low CODE_W bits of code. The speed bit gbe selects
  // the gigabit conversion of a start-of-frame code, and rev swaps the order
  // of a port job's loop subtraction for a reversed capture.
  typedef struct packed {
    ts_t                   a;
    ts_t                   b;
    ts_t                   c;
    ts_t                   d;
    logic                  rev;
    logic                  gbe;
    logic [SOF_CODE_W-1:0] code;
    logic [1:0]            mode;
  } seq_opnd_t;

  // Tagged result broadcast
  typedef struct packed {
    logic       valid;
    job_e       job;
    logic [1:0] sel;
    logic       last;
    ts_t        value;
    logic [1:0] flag;
  } seq_res_t;

endpackage
