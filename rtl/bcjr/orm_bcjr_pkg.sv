// =============================================================================
// orm_bcjr_pkg.sv : detector formats, trellis sizes and schedule
// =============================================================================

package orm_bcjr_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Trellis
  // ===========================================================================

  // The 2-tap target runs on the same 16 states with H[2] cleared.
  localparam int NUM_STATES = PAM_LEVELS * PAM_LEVELS;
  localparam int NUM_BRANCHES = NUM_STATES * PAM_LEVELS;
  localparam int STATE_W = $clog2(NUM_STATES);
  localparam int BRANCH_W = $clog2(NUM_BRANCHES);
  localparam int STEP_W = $clog2(SEG_SYM + 1);
  localparam int SYM_SEL_W = $clog2(SYM_PER_CLK);

  // branch index = 16 L(a[n]) + 4 L(a[n-1]) + L(a[n-2])
  typedef logic [SM_W-1:0] orm_bcjr_sm_t;
  typedef orm_bcjr_sm_t [NUM_STATES-1:0] orm_bcjr_sm_vec_t;
  typedef logic [NUM_STATES-1:0] orm_bcjr_mask_t;
  typedef logic [BM_W-1:0] orm_bcjr_bm_t;
  typedef orm_bcjr_bm_t [NUM_BRANCHES-1:0] orm_bcjr_bm_vec_t;
  typedef logic [PAM_LEVELS-1:0] orm_bcjr_levels_t;

  // One stored step of a recursion. lowest marks the lowest valid state, so
  // that the combination selects its base without a priority search.
  typedef struct packed {
    orm_bcjr_mask_t   lowest;
    orm_bcjr_mask_t   valid;
    orm_bcjr_sm_vec_t metric;
  } orm_bcjr_word_t;

  localparam int WORD_W = $bits(orm_bcjr_word_t);

  // ===========================================================================
  // Branch metric arithmetic
  // ===========================================================================

  // P = 2 Y carries the 7 fraction bits of the target output. YH is a sum
  // of three taps times at most 3.
  localparam int P_W = SYM_W + 1;
  localparam int YH_W = TGT_W + 4;
  localparam int PSQ_W = 2 * P_W - 1;
  localparam int SH_W = SCALE_W + TGT_W;
  localparam int SPSQ_W = SCALE_W + PSQ_W;
  localparam int PROD_W = P_W + SH_W;
  localparam int TERM_W = PROD_W + 2;
  localparam int PAIR_W = TERM_W + 1;
  localparam int YHSQ_W = 2 * YH_W - 1;
  localparam int VCONST_W = SCALE_W + YHSQ_W;
  localparam int BM_SHIFT = 2 * TGT_FRAC + SCALE_FRAC;
  // S D^2 + 2^23 is at most 65535 * 8704^2 + 2^23, below 2^43
  localparam int BM_SUM_W = 43;
  localparam int BM_MAX = (1 << BM_W) - 1;

  localparam logic [VCONST_W-1:0] BM_HALF = VCONST_W'(1) << (BM_SHIFT - 1);

  typedef logic signed [TGT_W-1:0] orm_bcjr_tap_t;
  typedef orm_bcjr_tap_t [TGT_TAPS-1:0] orm_bcjr_taps_t;
  typedef logic signed [SH_W-1:0] orm_bcjr_sh_t;
  typedef logic signed [PROD_W-1:0] orm_bcjr_prod_t;
  typedef logic signed [TERM_W-1:0] orm_bcjr_term_t;
  typedef logic signed [PAIR_W-1:0] orm_bcjr_pair_t;
  typedef logic signed [YH_W-1:0] orm_bcjr_yh_t;

  // ===========================================================================
  // Symbol metrics
  // ===========================================================================

  // Relative state metrics lie within +-1022, so a total lies within
  // -2044 to 2555. Invalid branches carry the largest total instead.
  localparam int TOTAL_W = SM_W + 2;
  localparam int DIFF_W = TOTAL_W + 1;
  localparam int SYMM_MAX = (1 << SYMM_W) - 1;

  localparam logic signed [TOTAL_W-1:0] TOTAL_NONE = {1'b0, {(TOTAL_W - 1) {1'b1}}};

  typedef logic signed [TOTAL_W-1:0] orm_bcjr_total_t;

  // ===========================================================================
  // Input beat and per-segment setup of one dimension
  // ===========================================================================

  typedef orm_sym_vec_t [NUM_POL-1:0] orm_bcjr_beat_t;
  typedef logic [SYM_PER_CLK-1:0][SYM_W-1:0] orm_bcjr_dim_beat_t;

  // A recursion gets one copy of its sample for P^2 and one for each
  // slice of every S H[i].
  localparam int SH_SLICES = 4;
  localparam int SH_SLICE_W = (SH_W + SH_SLICES - 1) / SH_SLICES;
  localparam int SAMPLE_COPIES = 1 + TGT_TAPS * SH_SLICES;

  typedef logic signed [SYM_W-1:0] orm_bcjr_sample_t;
  typedef orm_bcjr_sample_t [SAMPLE_COPIES-1:0] orm_bcjr_samples_t;

  typedef struct packed {
    orm_bcjr_sh_t [TGT_TAPS-1:0] sh;           // S H[i], S H[2] cleared for 2 taps
    logic [SCALE_W-1:0]          scale;
    logic [STATE_W-1:0]          start_state;  // s[0] from hist
    logic [STATE_W-1:0]          end_state;    // s[96] from the pilots
    orm_level_t [PILOT_SYM-1:0]  pilot;        // index 0 is step 93
  } orm_bcjr_setup_t;

  // The setup loader computes GEN_PER_CLK constants S * YH^2 + 2^23 a clock.
  localparam int GEN_PER_CLK = 8;
  localparam int GEN_GROUPS = NUM_BRANCHES / GEN_PER_CLK;
  localparam int GROUP_W = $clog2(GEN_GROUPS);

  typedef logic [VCONST_W-1:0] orm_bcjr_vconst_t;
  typedef orm_bcjr_vconst_t [GEN_PER_CLK-1:0] orm_bcjr_vgroup_t;
  typedef orm_bcjr_vconst_t [NUM_BRANCHES-1:0] orm_bcjr_vtable_t;

  // ===========================================================================
  // Engine schedule, clocks from the first run count
  // ===========================================================================

  localparam int QUEUE_RD_LAT = 0;
  localparam int BM_STAGES = 6;
  localparam int COMBINE_LAT = 4;

  localparam int READ_STEPS = SEG_SYM;
  localparam int ACS_OFFSET = QUEUE_RD_LAT + 1 + BM_STAGES;
  localparam int HALF_STEPS = SEG_SYM / 2;
  localparam int STORE_WORDS = HALF_STEPS - 1;

  // last count of a run, the collector starts the clock after it
  localparam int RUN_LAST = ACS_OFFSET + SEG_SYM - 1 + COMBINE_LAT - 1;

  // The loader starts LOAD_CLOCKS beats before a segment ends, so that it
  // never meets the previous run of the same engine in the reduced build.
  localparam int LOAD_LAT = 5;
  localparam int LOAD_CLOCKS = LOAD_LAT + GEN_GROUPS - 1;
  localparam int LOAD_BEAT = SEG_BEATS - LOAD_CLOCKS;
  localparam int SETUP_BUSY = ACS_OFFSET + SEG_SYM - 1;
  localparam int FREE_COUNT = SETUP_BUSY + 1 - LOAD_BEAT - LOAD_LAT;

  localparam int COUNT_W = $clog2(RUN_LAST + 1);
  localparam int ENGINE_W = $clog2(ENGINES_PER_DIM);

  // Neither count is a power of two, so reads by engine or beat are guarded.
  localparam logic [ENGINE_W-1:0] LAST_ENGINE = ENGINE_W'(ENGINES_PER_DIM - 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(SEG_BEATS - 1);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // signed value of level index l
  function automatic logic signed [3:0] orm_bcjr_level(input int l);
    return 4'(2 * l - 3);
  endfunction

  // output beat and symbol of a step
  function automatic logic [BEAT_W-1:0] orm_bcjr_beat_of(input logic [STEP_W-1:0] step);
    return BEAT_W'(int'(step) / SYM_PER_CLK);
  endfunction

  function automatic logic [SYM_SEL_W-1:0] orm_bcjr_symbol_of(input logic [STEP_W-1:0] step);
    return SYM_SEL_W'(int'(step) % SYM_PER_CLK);
  endfunction

  // lowest set bit of a mask as a mask of its own, empty when empty
  function automatic orm_bcjr_mask_t orm_bcjr_lowest_mask(input orm_bcjr_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // lowest set bit of a mask, 0 when empty
  function automatic logic [STATE_W-1:0] orm_bcjr_lowest(input orm_bcjr_mask_t mask);
    logic [STATE_W-1:0] index;
    index = '0;
    for (int s = NUM_STATES - 1; s >= 0; s--) begin
      if (mask[s]) begin
        index = STATE_W'(s);
      end
    end
    return index;
  endfunction

endpackage
