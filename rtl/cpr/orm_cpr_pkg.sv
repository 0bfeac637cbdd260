// =============================================================================
// orm_cpr_pkg.sv : carrier phase ring, formats and functions
// =============================================================================

package orm_cpr_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Ring and delay
  // ===========================================================================

  localparam int SPAN_MAX    = 4;
  localparam int WINDOW      = 2 * SPAN_MAX + 1;
  localparam int CENTER      = SPAN_MAX;
  localparam int RING_SEGS   = 10;
  localparam int RING_WORDS  = RING_SEGS * SEG_BEATS;
  localparam int RING_ADDR_W = $clog2(RING_WORDS);
  localparam int EST_MARGIN  = 50;
  localparam int DELAY       = (SPAN_MAX + 1) * SEG_BEATS + PRE_BEATS + EST_MARGIN;
  localparam int OCC_W       = $clog2(DELAY + 1);
  localparam int IDLE_END    = 256;
  localparam int IDLE_W      = $clog2(IDLE_END + 1);
  localparam int QUEUE_DEPTH = 16;
  localparam int PRE_IDX_W   = $clog2(PRE_SYM);

  // ===========================================================================
  // Formats
  // ===========================================================================

  localparam int REF_W            = 14;
  localparam int CORR_W           = 34;
  localparam int ENERGY_W         = 34;
  localparam int ENERGY_THR_SHIFT = 10;
  localparam int VEC_W            = 16;
  localparam int VEC_STEPS        = 14;
  localparam int QUARTER_W        = PHASE_W - 2;
  localparam int RES_W            = QUARTER_W;
  localparam int WEIGHT_W         = 8;
  localparam int WPROD_W          = WEIGHT_W + RES_W + 1;
  localparam int WSUM_W           = 26;
  localparam int BSUM_W           = 12;
  localparam int MEAN_W           = 14;
  localparam int INTERP_W         = 13;
  localparam int INTERP_FRAC      = 12;
  localparam int HALF_SEG         = SEG_SYM / 2;
  localparam int ROT_STEPS        = 14;
  localparam int ROT_GUARD        = 4;
  localparam int PERR_W           = 15;
  localparam int MSE_W            = 16;
  localparam int MSE_FRAC         = 10;
  localparam int RPT_LAT          = 4;
  localparam int THR_W            = 16;
  localparam int NRG_W            = 36;
  localparam int PILOT_ERR_W      = 3;
  localparam int PRE_LAT          = 4;
  localparam int MID_W            = 27;
  localparam int MID_SCALE        = 4;
  localparam int BCORR_W          = 39;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [PHASE_W-1:0] orm_phase_t;
  typedef logic signed [REF_W-1:0] orm_cpr_ref_t;
  typedef logic [NRG_W-1:0] orm_cpr_nrg_t;

  // settings bank
  typedef struct packed {
    logic [2:0]                      span;
    logic [SPAN_MAX:0][WEIGHT_W-1:0] weight;
    logic [WEIGHT_W-1:0]             mid_weight;
    logic [QUARTER_W-1:0]            outlier_thr;
    logic [THR_W-1:0]                energy_thr;
    logic [THR_W-1:0]                pilot_thr;
    logic [QUARTER_W-1:0]            phase_thr;
  } orm_cpr_set_t;

  // ring word, live clear for a virtual beat
  typedef struct packed {
    logic         live;
    logic         start;
    logic         orphan;  // real beat of a unit that no stream holds
    orm_tag_t     tag;
    orm_sym_vec_t x;
    orm_sym_vec_t y;
  } orm_cpr_word_t;

  localparam int WORD_W = $bits(orm_cpr_word_t);

  // boundary identity through the estimator
  typedef struct packed {
    logic virt;   // virtual beats only
    logic start;  // first boundary of its stream
    logic mid;    // holds a middle pilot
    logic bank;   // settings bank
    logic fill;   // filler after a stopped drain, never smoothed
  } orm_cpr_bnd_t;

  // smoothed boundary phase, with its check phase and the raw phase of the
  // next boundary
  typedef struct packed {
    logic       virt;
    logic       start;
    logic       present;
    orm_phase_t phase;
    orm_phase_t check;
    logic       next_present;
    orm_phase_t next_phase;
  } orm_cpr_rec_t;

  // per-segment results carried to the report
  typedef struct packed {
    logic       slip;
    logic       checked;    // the segment's own boundary has a raw phase
    logic       track;      // the segment has a phase test
    logic [1:0] quadrant;   // quadrant change G
    orm_phase_t track_err;  // track error before the quadrant change
  } orm_cpr_unit_t;

  // position of a beat within the superframe
  typedef struct packed {
    logic                 pre;
    logic [BEAT_W-1:0]    beat;
    logic [SEG_IDX_W-1:0] seg;
  } orm_cpr_pos_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // position that continues the stream after a beat
  function automatic orm_cpr_pos_t orm_cpr_next_pos(input orm_cpr_pos_t pos, input logic last);
    orm_cpr_pos_t next;
    next = pos;
    if (!last) begin
      next.beat = pos.beat + BEAT_W'(1);
    end else if (pos.pre) begin
      next = '{pre: 1'b0, beat: '0, seg: '0};
    end else if (pos.seg == SEG_IDX_W'(SEG_PER_SF - 1)) begin
      next = '{pre: 1'b1, beat: '0, seg: '0};
    end else begin
      next = '{pre: 1'b0, beat: '0, seg: pos.seg + SEG_IDX_W'(1)};
    end
    return next;
  endfunction

  // last beat of a preamble or segment
  function automatic logic orm_cpr_last_beat(input logic pre, input logic [BEAT_W-1:0] beat);
    return beat == BEAT_W'(pre ? PRE_BEATS - 1 : SEG_BEATS - 1);
  endfunction

  // Reference of one real dimension: 3 * (+-H0 +-H1 +-H2), exact
  function automatic orm_cpr_ref_t orm_cpr_ref(input logic [TGT_TAPS-1:0][TGT_W-1:0] taps,
                                               input logic [TGT_TAPS-1:0] neg,
                                               input logic three_tap);
    orm_cpr_ref_t sum;
    orm_cpr_ref_t tap;
    sum = '0;
    for (int index = 0; index < TGT_TAPS; index++) begin
      tap = REF_W'(signed'(taps[index]));
      if (index < TGT_TAPS - 1 || three_tap) begin
        sum = neg[index] ? sum - tap : sum + tap;
      end
    end
    return (sum <<< 1) + sum;
  endfunction

  // corner of preamble symbol n, with an index as wide as the preamble
  function automatic orm_corner_t orm_cpr_pre_corner(input int pol, input logic [PRE_IDX_W-1:0] n);
    logic [2*PRE_SYM-1:0] table_bits;
    table_bits = (pol == POL_X) ? PRE_TABLE_X : PRE_TABLE_Y;
    return orm_corner_t'({table_bits[{n, 1'b1}], table_bits[{n, 1'b0}]});
  endfunction

  // Interpolation weight of symbol n, round((n + 1) * 4096 / 96)
  function automatic logic [INTERP_W-1:0] orm_cpr_interp_weight(input int symbol);
    return INTERP_W'(((symbol + 1) * (2 << INTERP_FRAC) + SEG_SYM) / (2 * SEG_SYM));
  endfunction

  // least m >= 0 with -2^m <= value < 2^m
  function automatic int orm_cpr_bit_len(input logic signed [BCORR_W-1:0] value);
    logic [BCORR_W-1:0] magnitude;
    int length;
    magnitude = value[BCORR_W-1] ? ~value : value;
    length = 0;
    for (int index = 0; index < BCORR_W; index++) begin
      if (magnitude[index]) begin
        length = index + 1;
      end
    end
    return length;
  endfunction

endpackage
