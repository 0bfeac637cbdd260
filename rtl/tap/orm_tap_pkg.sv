// =============================================================================
// orm_tap_pkg.sv : acquisition and tracking formats, schedule, states
// =============================================================================

package orm_tap_pkg;

  import orm_pkg::*;
  import orm_cfo_pkg::*;

  // ===========================================================================
  // Schedule
  // ===========================================================================

`ifdef ORM_REDUCED
  localparam int ACQ_FIRST_SLOT = 4;
  localparam int ACQ_SLOT_STEP = 2;
`else
  localparam int ACQ_FIRST_SLOT = 12;
  localparam int ACQ_SLOT_STEP = 8;
`endif

  localparam int PASS_W = 4;  // acq_max_pass
  localparam int ACQ_LEAK = 6;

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
  localparam int MU_SHIFT_W = 6;

  // capture power and its reciprocal
  localparam int POWER_W = 28;  // 2 fraction bits
  localparam int POWER_MIN = 1 << 18;
  localparam int RECIP_W = 16;  // 15 fraction bits
  localparam int RECIP_EXP_W = $clog2(POWER_W);
  localparam int NORM_W = GRAD_W + RECIP_W;
  localparam int NORM_BASE = 18;  // tracking shift U + w - 18

  typedef struct packed {
    logic [RECIP_W-1:0]     mant;
    logic [RECIP_EXP_W-1:0] exp;
  } orm_tap_norm_t;

  typedef logic signed [NORM_W-1:0] orm_norm_prod_t;

  // ===========================================================================
  // Initial phase
  // ===========================================================================

  // Four pairs a clock keep the phase step ahead of pass 1's slot at full size.
  localparam int PHASE_LANES = (SYM_PER_CLK < 4) ? SYM_PER_CLK : 4;
  localparam int PHASE_SUM_W = 16;  // 59 samples of at most 2^9
  localparam int PHASE_CORR_W = 31;  // 8 fraction bits
  localparam int PHASE_IN_W = 12;
  localparam int PHASE_STEPS = 10;
  localparam int PHASE_GUARD = 2;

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
  // Tracking target from orm_tgt
  // ===========================================================================

  localparam int TRK_TGT_LAT = 7;
  localparam int MONIC_MIN = 32;  // 0.25, smallest leading tap made monic
  localparam int MONIC_ONE = 1 << TGT_FRAC;
  localparam int LEAD_W = TGT_W - 1;  // a leading tap made monic is positive

  typedef logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] orm_dim_taps_t;

  typedef struct packed {
    logic          three_tap;
    orm_dim_taps_t c;
  } orm_trk_tgt_t;

  // ===========================================================================
  // States and configuration bank
  // ===========================================================================

  typedef enum logic [1:0] {
    TAP_WAIT    = 2'd0,
    TAP_RUN     = 2'd1,
    TAP_TRACK   = 2'd2,
    TAP_RETRAIN = 2'd3
  } orm_tap_state_e;

  typedef enum logic [1:0] {
    OUT_NONE     = 2'd0,
    OUT_ACQUIRED = 2'd1,
    OUT_CONTINUE = 2'd2
  } orm_tap_outcome_e;

  typedef struct packed {
    logic [3:0]                                         mu_acq_log2;
    logic [PASS_W-1:0]                                  acq_max_pass;
    logic [MSE_W-1:0]                                   acq_mse_thr;
    logic                                               train_three_tap;
    logic signed [TGT_TAPS-1:0][TGT_W-1:0]              train_h;
    logic                                               tgt_ls_mode;
    logic                                               tgt_three_tap;
    logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] tgt_h;
  } orm_tap_bank_t;

  typedef enum logic [1:0] {
    REQ_ACQ     = 2'd0,
    REQ_UPDATE  = 2'd1,
    REQ_RETRAIN = 2'd2,
    REQ_TOUCH   = 2'd3
  } orm_tap_req_e;

  // ===========================================================================
  // Tracking
  // ===========================================================================

  // An outcome of segment k applies at k + D_DD, after the decisions of k
  // have come back from the detector.
`ifdef ORM_REDUCED
  localparam int D_DD = 13;
  localparam int RGR_SLOTS = 16;
  localparam int SET_QUEUE = 16;
`else
  localparam int D_DD = 28;
  localparam int RGR_SLOTS = 32;
  localparam int SET_QUEUE = 32;
`endif

  localparam int RGR_SLOT_W = $clog2(RGR_SLOTS);
  localparam int TRK_POS = 2;  // pilot positions 94 and 95
  localparam int TRK_FIRST_SYM = SEG_SYM - TRK_POS;
  localparam int RPT_QUEUE = 16;
  localparam int TRK_FAST = 256;
  localparam int TRK_BOOST = 2;
  localparam int UPD_COUNT_W = 9;
  localparam int ACQ_CHECK = 8;
  localparam int CHECK_W = 4;
  localparam int CHECK_SUM_W = 19;
  localparam int ERR_LAT = 4;  // report to rotated errors
  localparam int ACC_W = 33;  // 31 fraction bits
  localparam int ACC_SHIFT = 17;  // accumulator over tap fraction bits
  localparam int STEP_W = ACC_W + 2;  // each step saturates to this width
  localparam int LOG2_W = 4;
  localparam int PILOT_MSE_W = 16;
  localparam int DIV_RUN_W = 8;

  // ===========================================================================
  // Decision-directed positions
  // ===========================================================================

  localparam int DD_M = 11;
  localparam int DD_POS[DD_M] = '{4, 12, 21, 29, 38, 46, 55, 63, 71, 80, 88};
  localparam int POS_MAX = 12;  // pilot and data positions of one update
  localparam int DD_J_W = $clog2(DD_M);
  localparam int DD_WORDS = RGR_SLOTS * DD_M;
  localparam int DD_ADDR_W = $clog2(DD_WORDS);
  localparam int DD_GAP_MIN = 8;  // one position a beat at full size
  localparam int DD_FIRST_MIN = FIR_TAPS / 2 - 2;  // window inside the segment
  localparam int DD_LAST_MAX = DATA_SYM - 1;

  typedef logic [DD_J_W-1:0] orm_dd_j_t;
  typedef logic [DD_ADDR_W-1:0] orm_dd_addr_t;

  // regressor of a data position, index k holds x[2m + 5 - k]
  typedef orm_drot_smp_t [FIR_TAPS-1:0] orm_dd_win_t;
  typedef orm_dd_win_t [NUM_POL-1:0] orm_dd_rgr_t;

  // rotated symbol and its phase, from link E
  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    orm_sym_t           y;
    orm_sym_t           x;
  } orm_dd_rot_t;

  typedef struct packed {
    orm_cerr_t y;
    orm_cerr_t x;
  } orm_dd_err_t;

  // beat of link E and of the decisions that holds position j
  function automatic int orm_dd_beat(input orm_dd_j_t j);
    return DD_POS[j] / SYM_PER_CLK;
  endfunction

  // beat of link C that brings the newest sample 2m + 5 of position j
  function automatic int orm_dd_win_beat(input orm_dd_j_t j);
    return (2 * DD_POS[j] + FIR_TAPS / 2) / SMP_PER_CLK;
  endfunction

  function automatic orm_dd_addr_t orm_dd_addr(input logic [RGR_SLOT_W-1:0] slot,
                                               input orm_dd_j_t j);
    return orm_dd_addr_t'(slot) * orm_dd_addr_t'(DD_M) + orm_dd_addr_t'(j);
  endfunction

  typedef logic signed [ACC_W-1:0] orm_acc_t;

  typedef struct packed {
    orm_acc_t re;
    orm_acc_t im;
  } orm_cacc_t;

  typedef orm_cacc_t [FIR_TAPS-1:0] orm_acc_row_t;
  typedef orm_acc_row_t [NUM_POL-1:0][NUM_POL-1:0] orm_acc_set_t;

  // index 0 is symbol 94
  typedef orm_cerr_t [TRK_POS-1:0] orm_pos_err_t;
  typedef orm_pos_err_t [NUM_POL-1:0] orm_trk_err_t;
  typedef logic [TRK_POS-1:0][PHASE_W-1:0] orm_trk_phase_t;

  typedef struct packed {
    logic         retrain;
    logic         dd;
    logic         three_tap;
    orm_seg_id_t  id;
    orm_trk_err_t err;
  } orm_trk_entry_t;

  typedef struct packed {
    logic [LOG2_W-1:0]      mu_trk_log2;
    logic [LOG2_W-1:0]      leak_log2;
    logic                   dd_en;
    logic [LOG2_W-1:0]      mu_dd_log2;
    logic [PILOT_MSE_W-1:0] div_mse_thr;
    logic [DIV_RUN_W-1:0]   div_run;
  } orm_trk_bank_t;

  // finished set waiting for its swap
  typedef struct packed {
    logic         retrain;
    orm_seg_id_t  id;
    orm_tap_set_t taps;
  } orm_set_entry_t;

  // ===========================================================================
  // Step and saturating sums
  // ===========================================================================

  // wide enough for a rounded step and for the accumulator's three-term sum
  localparam int TAP_WIDE_W = NORM_W + 1;

  typedef logic signed [TAP_WIDE_W-1:0] orm_tap_wide_t;

  // clamp to the signed range of width bits
  function automatic orm_tap_wide_t orm_tap_sat(input orm_tap_wide_t value, input int width);
    orm_tap_wide_t top;
    top = (orm_tap_wide_t'(1) <<< (width - 1)) - 1;
    if (value > top) begin
      return top;
    end
    if (value < -top - 1) begin
      return -top - 1;
    end
    return value;
  endfunction

  // sat_width(floor((value + 2^(shift-1)) / 2^shift)), the normalized LMS step
  function automatic orm_tap_wide_t orm_tap_step(
      input orm_norm_prod_t value, input logic [MU_SHIFT_W-1:0] shift, input int width);
    logic          [MU_SHIFT_W-1:0] cut;
    orm_tap_wide_t                  sum;
    // Every shift from NORM_W up rounds a product to 0, so the shift is capped
    // there to keep the round carry inside TAP_WIDE_W bits.
    cut = (shift > MU_SHIFT_W'(NORM_W)) ? MU_SHIFT_W'(NORM_W) : shift;
    if (cut == '0) begin
      return orm_tap_sat(orm_tap_wide_t'(value), width);
    end
    sum = orm_tap_wide_t'(value) + (orm_tap_wide_t'(1) <<< (cut - 1'b1));
    return orm_tap_sat(sum >>> cut, width);
  endfunction

  // sat_width(base - leak + step), base and leak of width bits, step of width + 2
  function automatic orm_tap_wide_t orm_tap_add3(input orm_tap_wide_t base,
                                                 input orm_tap_wide_t leak,
                                                 input orm_tap_wide_t step, input int width);
    orm_tap_wide_t sum;
    // The sum needs width + 3 bits. The bits above are cut so that the adder
    // is only as long as the operands.
    sum = base - leak + step;
    sum = (sum <<< (TAP_WIDE_W - width - 3)) >>> (TAP_WIDE_W - width - 3);
    return orm_tap_sat(sum, width);
  endfunction

endpackage
