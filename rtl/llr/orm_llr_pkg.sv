// =============================================================================
// orm_llr_pkg.sv : output FIFO constants and beat formats
// =============================================================================

package orm_llr_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Output geometry
  // ===========================================================================

  localparam int LAST_OUT_SYMS = LAST_DATA_SYMS;
  localparam int SYM_BYTES = LLR_PER_SYM * LLR_W / 8;
  localparam int FIFO_SEGS = 4;
  localparam int FIFO_BEATS = FIFO_SEGS * OUT_BEATS;
  localparam int FIFO_CNT_W = $clog2(FIFO_BEATS + 1);
  localparam int LLR_LATENCY = 4;

  localparam logic [AXIS_KEEP_W-1:0] LAST_KEEP = AXIS_KEEP_W'((1 << (SYM_BYTES * LAST_OUT_SYMS)) - 1);

  // ===========================================================================
  // LLR pipeline
  // ===========================================================================

  localparam int BITS_PER_DIM = 2;  // Gray b0, b1
  localparam int DIFF_W = SYMM_W + 1;
  localparam int PROD_W = DIFF_W + LLR_SCALE_W;

  typedef logic signed [DIFF_W-1:0] orm_llr_diff_t;
  typedef logic signed [PROD_W-1:0] orm_llr_prod_t;
  typedef logic [LLR_SCALE_W-1:0] orm_llr_scale_t;

  // ===========================================================================
  // Beat formats
  // ===========================================================================

  localparam int USER_W = 10;

  typedef struct packed {
    logic                 dropped;
    logic                 invalid;
    logic [SEG_IDX_W-1:0] seg;
    logic                 sf_start;
  } orm_llr_user_t;

  // tag fields that travel with a beat through the LLR pipeline
  typedef struct packed {
    logic                 pre;
    logic                 first;
    logic [BEAT_W-1:0]    beat;
    logic [SEG_IDX_W-1:0] seg;
    logic                 good;
    logic                 emit;
  } orm_llr_side_t;

  // one FIFO word
  typedef struct packed {
    orm_llr_user_t          user;
    logic                   last;
    logic [AXIS_DATA_W-1:0] data;
  } orm_llr_word_t;

  localparam int WORD_W = $bits(orm_llr_word_t);

endpackage
