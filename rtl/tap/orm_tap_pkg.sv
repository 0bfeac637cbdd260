// =============================================================================
// orm_tap_pkg.sv : acquisition schedule, LMS formats and states
// =============================================================================

package orm_tap_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Schedule
  // ===========================================================================

`ifdef ORM_REDUCED
  localparam int ACQ_FIRST_SLOT = 3;
  localparam int ACQ_SLOT_STEP = 2;
`else
  localparam int ACQ_FIRST_SLOT = 11;
  localparam int ACQ_SLOT_STEP = 8;
`endif

  localparam int PASS_W = 4;  // acq_max_pass

  // ===========================================================================
  // Capture
  // ===========================================================================

  localparam int CAP_WORDS = PRE_BEATS;
  localparam int CAP_WORD_W = NUM_POL * SMP_PER_CLK * $bits(orm_drot_smp_t);
  localparam int CAP_ADDR_W = $clog2(CAP_WORDS);
  localparam int PAIRS = PRE_SYM;  // sample pairs of the preamble
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int PAIRS_PER_CAP = SYM_PER_CLK;

  // ===========================================================================
  // LMS
  // ===========================================================================

  localparam int ACQ_SYM_FIRST = 3;
  localparam int ACQ_SYM_LAST = 61;
  localparam int ERR_W = 16;  // 7 fraction bits
  localparam int ERR_FRAC = TGT_FRAC;
  localparam int GRAD_W = 32;  // 8 fraction bits
  localparam int SQ_SUM_W = 38;  // 14 fraction bits
  localparam int MSE_W = 16;  // 8 fraction bits
  localparam int MSE_SHIFT = 13;
  localparam int MU_BASE = 2;  // shift = mu_acq_log2 + 2
  localparam int MU_SHIFT_W = 5;

  typedef logic signed [ERR_W-1:0] orm_err_t;
  typedef logic signed [GRAD_W-1:0] orm_grad_t;

  typedef struct packed {
    orm_err_t re;
    orm_err_t im;
  } orm_cerr_t;

  typedef struct packed {
    orm_grad_t re;
    orm_grad_t im;
  } orm_cgrad_t;

  typedef orm_cgrad_t [FIR_TAPS-1:0] orm_grad_row_t;
  typedef orm_grad_row_t [NUM_POL-1:0][NUM_POL-1:0] orm_grad_set_t;

  // ===========================================================================
  // States and configuration bank
  // ===========================================================================

  typedef enum logic [1:0] {
    TAP_WAIT  = 2'd0,
    TAP_RUN   = 2'd1,
    TAP_TRACK = 2'd2
  } orm_tap_state_e;

  typedef enum logic [1:0] {
    OUT_NONE     = 2'd0,
    OUT_ACQUIRED = 2'd1,
    OUT_CONTINUE = 2'd2,
    OUT_FAILED   = 2'd3
  } orm_tap_outcome_e;

  typedef struct packed {
    logic [3:0]                            mu_acq_log2;
    logic [PASS_W-1:0]                     acq_max_pass;
    logic [MSE_W-1:0]                      acq_mse_thr;
    logic                                  train_three_tap;
    logic signed [TGT_TAPS-1:0][TGT_W-1:0] train_h;
  } orm_tap_bank_t;

endpackage
