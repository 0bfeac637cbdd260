// =============================================================================
// orm_pkg.sv : build parameters, frame, tag, formats and configuration
// =============================================================================

package orm_pkg;

  // ===========================================================================
  // Build parameters
  // ===========================================================================

`ifdef ORM_REDUCED
  localparam int SYM_PER_CLK     = 2;
  localparam int ENGINES_PER_DIM = 3;
`else
  localparam int SYM_PER_CLK     = 8;
  localparam int ENGINES_PER_DIM = 10;
`endif

  localparam int SMP_PER_CLK = 2 * SYM_PER_CLK;  // T/2 samples per polarization
  localparam int NUM_POL     = 2;
  localparam int NUM_DIM     = 4;                // X I, X Q, Y I, Y Q
  localparam int NUM_ENGINES = NUM_DIM * ENGINES_PER_DIM;

  localparam int DIM_XI = 0;
  localparam int DIM_XQ = 1;
  localparam int DIM_YI = 2;
  localparam int DIM_YQ = 3;

  // clocks from i_rst_n to every unit, through orm_reset_pipe
  localparam int RESET_CLOCKS = 2;

  localparam int POL_X = 0;
  localparam int POL_Y = 1;

  // ===========================================================================
  // Frame
  // ===========================================================================

  localparam int PRE_SYM        = 64;
  localparam int SEG_SYM        = 96;
  localparam int PILOT_SYM      = 3;
  localparam int DATA_SYM       = SEG_SYM - PILOT_SYM;  // 93
  localparam int SEG_PER_SF     = 128;
  localparam int SF_SYM         = PRE_SYM + SEG_PER_SF * SEG_SYM;

  localparam int PRE_BEATS      = PRE_SYM / SYM_PER_CLK;
  localparam int SEG_BEATS      = SEG_SYM / SYM_PER_CLK;
  localparam int SF_BEATS       = PRE_BEATS + SEG_PER_SF * SEG_BEATS;
  localparam int OUT_BEATS      = (DATA_SYM + SYM_PER_CLK - 1) / SYM_PER_CLK;  // 12 full, 47 reduced
  localparam int LAST_DATA_SYMS = DATA_SYM - (OUT_BEATS - 1) * SYM_PER_CLK;     // 5 full, 1 reduced

  localparam int BEAT_W         = $clog2(SEG_BEATS);
  localparam int SEG_IDX_W      = $clog2(SEG_PER_SF);
  localparam int SYM_IDX_W      = $clog2(SEG_SYM);
  localparam int EPOCH_W        = 2;

  // Preamble table, generated (X and Y, two bits a symbol, I in the low bit)
`include "orm_preamble.svh"

  // ===========================================================================
  // Symbols and corners
  // ===========================================================================

  // PAM4 level index: 0 = -3, 1 = -1, 2 = +1, 3 = +3
  localparam int PAM_LEVELS = 4;
  localparam int LEVEL_W    = 2;
  typedef logic [LEVEL_W-1:0] orm_level_t;

  localparam orm_level_t LEVEL_M3 = 2'd0;
  localparam orm_level_t LEVEL_M1 = 2'd1;
  localparam orm_level_t LEVEL_P1 = 2'd2;
  localparam orm_level_t LEVEL_P3 = 2'd3;

  // Outer corner of a pilot or preamble symbol: a set bit means -3
  typedef struct packed {
    logic q_neg;
    logic i_neg;
  } orm_corner_t;

  // ===========================================================================
  // Position tag
  // ===========================================================================

  typedef orm_corner_t [PILOT_SYM-1:0] orm_pilot_run_t;  // index 0 is symbol 93
  typedef orm_corner_t [1:0] orm_hist_t;                 // index 1 is symbol -1

  typedef struct packed {
    logic                          pre;       // preamble beat
    logic                          first;     // first beat of preamble or segment
    logic                          last;      // last beat of preamble or segment
    logic [BEAT_W-1:0]             beat;      // beat index within it
    logic [SEG_IDX_W-1:0]          seg;       // segment index, 0 on preamble beats
    logic [EPOCH_W-1:0]            epoch;     // superframe count, configuration bank
    logic                          matched;   // preamble passed correlation
    logic                          good;      // quality, cleared marks the segment invalid
    logic                          emit;      // framer in lock or flywheel at the first beat
    orm_pilot_run_t [NUM_POL-1:0]  pilots;    // the segment's own pilot run
    orm_hist_t [NUM_POL-1:0]       hist;      // two known symbols before the segment
  } orm_tag_t;

  localparam int TAG_W = $bits(orm_tag_t);

  // ===========================================================================
  // Fixed-point formats (width, fraction bits); round half up, saturate
  // ===========================================================================

  // input samples, integers
  localparam int RX_W        = 8;

  // derotated samples out of the NCO
  localparam int DROT_W      = 10;
  localparam int DROT_FRAC   = 1;

  // equalizer taps
  localparam int TAP_W       = 16;
  localparam int TAP_FRAC    = 14;
  localparam int FIR_TAPS    = 11;

  // equalized and rotated symbols, 16QAM levels at +-1, +-3
  localparam int SYM_W       = 12;
  localparam int SYM_FRAC    = 6;

  // phase in turns, unsigned, 2^PHASE_W is one turn
  localparam int PHASE_W     = 16;

  // partial-response target taps
  localparam int TGT_W       = 10;
  localparam int TGT_FRAC    = 7;
  localparam int TGT_TAPS    = 3;

  // noise variance in symbol units squared, unsigned
  localparam int NVAR_W      = 16;
  localparam int NVAR_FRAC   = 12;

  // branch-metric scale, unsigned
  localparam int SCALE_W     = 16;
  localparam int SCALE_FRAC  = 10;

  // detector metrics, integers
  localparam int BM_W        = 9;
  localparam int SM_W        = 12;
  localparam int SYMM_W      = 10;

  // bit LLRs and their scale
  localparam int LLR_W       = 6;
  localparam int LLR_MAX     = 31;
  localparam int LLR_SCALE_W    = 8;
  localparam int LLR_SCALE_FRAC = 6;

  localparam int LLR_PER_SYM  = 8;  // 16QAM on two polarizations
  localparam int LLR_PER_BEAT = LLR_PER_SYM * SYM_PER_CLK;
  localparam int AXIS_DATA_W  = LLR_W * LLR_PER_BEAT;
  localparam int AXIS_KEEP_W  = AXIS_DATA_W / 8;
  localparam int AXIS_USER_W  = 10;

  // ===========================================================================
  // Data beats between units
  // ===========================================================================

  typedef struct packed {
    logic signed [RX_W-1:0] re;
    logic signed [RX_W-1:0] im;
  } orm_rx_smp_t;

  typedef struct packed {
    logic signed [DROT_W-1:0] re;
    logic signed [DROT_W-1:0] im;
  } orm_drot_smp_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } orm_sym_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } orm_tap_t;

  typedef orm_rx_smp_t   [SMP_PER_CLK-1:0] orm_rx_vec_t;
  typedef orm_drot_smp_t [SMP_PER_CLK-1:0] orm_drot_vec_t;
  typedef orm_sym_t      [SYM_PER_CLK-1:0] orm_sym_vec_t;

  // filter h[out_pol][in_pol][tap]
  typedef orm_tap_t [FIR_TAPS-1:0] orm_fir_t;
  typedef orm_fir_t [NUM_POL-1:0][NUM_POL-1:0] orm_tap_set_t;

  // four symbol metrics of one real symbol, indexed by level
  typedef logic [PAM_LEVELS-1:0][SYMM_W-1:0] orm_symm_t;
  typedef orm_symm_t [SYM_PER_CLK-1:0] orm_symm_vec_t;

  // hard decision of one real symbol per lane, level index
  typedef orm_level_t [SYM_PER_CLK-1:0] orm_dec_vec_t;

  // carrier phase with which each symbol of a beat was rotated
  typedef logic [SYM_PER_CLK-1:0][PHASE_W-1:0] orm_phase_vec_t;

  // ===========================================================================
  // Target set
  // ===========================================================================

  typedef struct packed {
    logic signed [TGT_TAPS-1:0][TGT_W-1:0] h;      // h[0] multiplies the newest symbol
    logic [SCALE_W-1:0]                    scale;  // branch-metric scale
  } orm_dim_tgt_t;

  typedef struct packed {
    logic                        three_tap;  // 16 states when set, 4 when clear
    orm_dim_tgt_t [NUM_DIM-1:0]  dim;
  } orm_tgt_set_t;

  // ===========================================================================
  // Configuration, committed set
  // ===========================================================================

  typedef enum logic [1:0] {
    SYNC_HUNT     = 2'd0,
    SYNC_VERIFY   = 2'd1,
    SYNC_LOCK     = 2'd2,
    SYNC_FLYWHEEL = 2'd3
  } orm_sync_state_e;

  localparam int PRBS_MAX_LEN = 31;

  typedef struct packed {
    // input power and blanking
    logic [3:0]                    pwr_window_log2;  // window of 2^n beats
    logic [15:0]                   los_thr;          // mean power below this: loss of signal
    logic [15:0]                   los_hyst;         // added to los_thr to leave loss of signal
    logic [15:0]                   blank_thr;        // beat power below this counts as blank
    logic [7:0]                    blank_run;        // beats below blank_thr that start blanking
    // framer
    logic [7:0]                    corr_thr;         // correlation threshold against power
    logic [4:0]                    prbs_len;
    logic [PRBS_MAX_LEN-1:0]       prbs_taps;
    logic [PRBS_MAX_LEN-1:0]       prbs_seed_x;
    logic [PRBS_MAX_LEN-1:0]       prbs_seed_y;
    logic [7:0]                    lof_pilot_run;    // failed pilot checks that declare loss of frame
    // frequency loop
    logic [7:0]                    cfo_kp;
    logic [7:0]                    cfo_ki;
    // equalizer adaptation
    logic [3:0]                    mu_acq_log2;
    logic [3:0]                    mu_trk_log2;
    logic [3:0]                    leak_log2;
    logic [3:0]                    acq_max_pass;
    logic [15:0]                   acq_mse_thr;
    logic [15:0]                   div_mse_thr;
    logic [7:0]                    div_run;
    logic                          dd_en;            // decision-directed tracking terms
    logic [3:0]                    mu_dd_log2;       // step shift of the decision-directed terms
    // training target, also the target until the first fit
    logic                          train_three_tap;
    logic signed [TGT_TAPS-1:0][TGT_W-1:0] train_h;
    // carrier recovery
    logic [2:0]                    cpr_span;         // N, 0 to 4
    logic [4:0][7:0]               cpr_weight;       // weight of neighbour distance 0 to 4
    logic [PHASE_W-3:0]            cpr_outlier_thr;  // residual limit, below pi/4
    logic [15:0]                   cpr_energy_thr;   // least known target energy at a boundary
    logic [15:0]                   pilot_err_thr;    // pilot check threshold
    logic [7:0]                    cpr_mid_weight;   // weight of the middle pilot in a boundary phase
    logic [PHASE_W-3:0]            pilot_phase_thr;  // pilot check limit on the predicted-track error
    // target and detector
    logic                          tgt_ls_mode;      // least squares when set, fixed when clear
    logic                          tgt_three_tap;
    logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] tgt_h;
    logic [NUM_DIM-1:0][NVAR_W-1:0] tgt_nvar;
    logic [7:0]                    bm_gain;          // metric units per nat
    // output
    logic [LLR_SCALE_W-1:0]        llr_scale;
  } orm_cfg_t;

  // ===========================================================================
  // Rounding and saturation
  // ===========================================================================

  localparam int ARITH_W = 64;
  typedef logic signed [ARITH_W-1:0] orm_arith_t;

  // floor(value / 2^shift + 1/2)
  function automatic orm_arith_t orm_round(input orm_arith_t value, input int shift);
    orm_arith_t half;
    if (shift <= 0) begin
      return value;
    end
    half = orm_arith_t'(1) <<< (shift - 1);
    return (value + half) >>> shift;
  endfunction

  // clamp to the signed range of width bits
  function automatic orm_arith_t orm_sat(input orm_arith_t value, input int width);
    orm_arith_t top;
    orm_arith_t bottom;
    top    = (orm_arith_t'(1) <<< (width - 1)) - 1;
    bottom = -(orm_arith_t'(1) <<< (width - 1));
    if (value > top) begin
      return top;
    end
    if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

  // clamp to the unsigned range of width bits
  function automatic orm_arith_t orm_sat_u(input orm_arith_t value, input int width);
    orm_arith_t top;
    top = (orm_arith_t'(1) <<< width) - 1;
    if (value > top) begin
      return top;
    end
    if (value < 0) begin
      return '0;
    end
    return value;
  endfunction

  function automatic orm_arith_t orm_round_sat(input orm_arith_t value, input int shift,
                                               input int width);
    return orm_sat(orm_round(value, shift), width);
  endfunction

  function automatic orm_arith_t orm_round_sat_u(input orm_arith_t value, input int shift,
                                                 input int width);
    return orm_sat_u(orm_round(value, shift), width);
  endfunction

  // ===========================================================================
  // Symbol helpers
  // ===========================================================================

  // signed level value of a PAM4 index (-3, -1, 1, 3)
  function automatic logic signed [3:0] orm_level_value(input orm_level_t level);
    return 4'(signed'({1'b0, level, 1'b0})) - 4'sd3;
  endfunction

  // PAM4 index of a corner component
  function automatic orm_level_t orm_corner_level(input logic neg);
    return neg ? LEVEL_M3 : LEVEL_P3;
  endfunction

  // corner of preamble symbol n of a polarization
  function automatic orm_corner_t orm_pre_corner(input int pol, input int n);
    logic [2*PRE_SYM-1:0] table_bits;
    table_bits = (pol == POL_X) ? PRE_TABLE_X : PRE_TABLE_Y;
    return orm_corner_t'({table_bits[2*n+1], table_bits[2*n]});
  endfunction

endpackage
