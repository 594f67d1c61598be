// Otley-DC sequencer micro-op types

package odc_seq_pkg;

  // Micro-op counter width, enough for the longest program of six ops
  localparam int STEP_W = 3;

  // Program classes
  typedef enum logic [2:0] {
    CLS_FRAME,
    CLS_TDIFF,
    CLS_OFS,
    CLS_PORT,
    CLS_LATCH,
    CLS_SYNC
  } cls_e;

  // Second adder operand
  typedef enum logic [2:0] {
    Y_ZERO,
    Y_PHASE,
    Y_B,
    Y_C,
    Y_D
  } ysel_e;

  // Result format on the broadcast
  typedef enum logic [1:0] {
    FMT_WIDE,
    FMT_ZERO,
    FMT_SIGN,
    FMT_BORROW
  } fmt_e;

  // Flag rule of a result
  typedef enum logic [1:0] {
    FLAG_NONE,
    FLAG_RANGE,
    FLAG_SYNC
  } flag_e;

  // Micro-op
  typedef struct packed {
    logic       hi;
    logic       x_sum;
    ysel_e      y_sel;
    logic       sub;
    logic       wr_a;
    logic       emit;
    logic [1:0] sel;
    logic       last;
    fmt_e       fmt;
    flag_e      flag;
  } uop_t;

endpackage
