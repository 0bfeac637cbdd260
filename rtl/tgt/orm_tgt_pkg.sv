// =============================================================================
// orm_tgt_pkg.sv : least-squares target fit, formats and types
// =============================================================================

package orm_tgt_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Fit rules
  // ===========================================================================

  localparam int LS_MIN_POS    = 96;
  localparam int LS_MIN_ENERGY = 4096;  // 0.25 with 14 fraction bits
  localparam int LS_SOLVE_MAX  = 600;

  // ===========================================================================
  // Formats
  // ===========================================================================

  localparam int COUNT_W = 9;
  localparam int GRAM_W  = 10;
  localparam int CORR_W  = 21;
  localparam int POWER_W = 31;
  localparam int DET_W   = 27;  // 3 D3

  localparam int POS_MAX = (PRE_SYM - 1) + SEG_PER_SF * 2;

  // ===========================================================================
  // Closed fit and its solution
  // ===========================================================================

  typedef struct packed {
    logic signed [GRAM_W-1:0]      g01;
    logic signed [GRAM_W-1:0]      g02;
    logic signed [GRAM_W-1:0]      g12;
    logic signed [2:0][CORR_W-1:0] b;
    logic [POWER_W-1:0]            q;
  } orm_fit_dim_t;

  typedef struct packed {
    logic [EPOCH_W-1:0]         epoch;
    logic                       three_tap;
    logic                       matched;
    logic                       blanked;
    logic [COUNT_W-1:0]         count;
    orm_fit_dim_t [NUM_DIM-1:0] dim;
  } orm_fit_t;

  typedef struct packed {
    logic [EPOCH_W-1:0]                                 epoch;
    logic                                               three_tap;
    logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] h;
    logic [NUM_DIM-1:0][NVAR_W-1:0]                     nvar;
  } orm_fit_set_t;

  // ===========================================================================
  // Solver program
  // ===========================================================================

  localparam int OPA_W   = 21;
  localparam int OPB_W   = 18;
  localparam int PROD_W  = OPA_W + OPB_W;
  localparam int ACC_W   = 62;
  localparam int REG_W   = 40;
  localparam int SHIFT_W = 5;
  localparam int SPLIT   = 20;  // low part of a wide operand

  // operands of the multiplier
  typedef enum logic [5:0] {
    OPD_ONE,
    OPD_N,
    OPD_A,
    OPD_B,
    OPD_C,
    OPD_B0,
    OPD_B1,
    OPD_B2,
    OPD_Q_LO,
    OPD_Q_HI,
    OPD_W,
    OPD_V,
    OPD_M00,
    OPD_M11,
    OPD_M22,
    OPD_M01,
    OPD_M02,
    OPD_M12,
    OPD_K0_LO,
    OPD_K0_HI,
    OPD_K1_LO,
    OPD_K1_HI,
    OPD_K2_LO,
    OPD_K2_HI,
    OPD_H0,
    OPD_H1,
    OPD_H2,
    OPD_E,
    OPD_HH01,
    OPD_HH02,
    OPD_HH12,
    OPD_RES_LO,
    OPD_RES_HI
  } orm_tgt_opd_e;

  // registers written by the solver
  typedef enum logic [4:0] {
    REG_NN,
    REG_M00,
    REG_M11,
    REG_M22,
    REG_M01,
    REG_M02,
    REG_M12,
    REG_D3,
    REG_ND2,
    REG_K0,
    REG_K1,
    REG_K2,
    REG_H0,
    REG_H1,
    REG_H2,
    REG_E,
    REG_HH01,
    REG_HH02,
    REG_HH12,
    REG_RES,
    REG_NVAR
  } orm_tgt_reg_e;

  localparam int NUM_REGS = 21;

  // write-back of an accumulated sum
  typedef enum logic [1:0] {
    POST_PLAIN,
    POST_TAP,    // round by 2^(14 + w), target format
    POST_NVAR    // round by 2^(17 + z), noise variance format
  } orm_tgt_post_e;

  typedef struct packed {
    logic               valid;
    logic               first;  // clears the accumulator
    logic               last;   // writes the sum back
    logic               neg;
    logic [SHIFT_W-1:0] shift;
    orm_tgt_opd_e       opa;
    orm_tgt_opd_e       opb;
    orm_tgt_reg_e       dest;
    orm_tgt_post_e      post;
  } orm_tgt_op_t;

endpackage
