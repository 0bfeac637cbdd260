// =============================================================================
// orm_cfo_pkg.sv : NCO, offset estimate and segment numbering constants
// =============================================================================

package orm_cfo_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Segment numbering across superframes
  // ===========================================================================

  localparam int SEG_ID_W = EPOCH_W + SEG_IDX_W;
  typedef logic [SEG_ID_W-1:0] orm_seg_id_t;

  // half the numbering circle: a segment within this distance ahead is later
  localparam orm_seg_id_t SEG_ID_HALF = orm_seg_id_t'(1 << (SEG_ID_W - 1));

  function automatic orm_seg_id_t orm_seg_id(input logic [EPOCH_W-1:0] epoch,
                                             input logic [SEG_IDX_W-1:0] seg);
    return {epoch, seg};
  endfunction

  // segment a lies before segment b
  function automatic logic orm_seg_before(input orm_seg_id_t a, input orm_seg_id_t b);
    orm_seg_id_t distance;
    distance = b - a;
    return (distance != '0) && (distance < SEG_ID_HALF);
  endfunction

  // ===========================================================================
  // NCO
  // ===========================================================================

  localparam int NCO_W = 32;  // phase, 2^32 is one turn
  localparam int FREQ_W = 32;  // signed, turns per T/2 sample
  localparam int NCO_IDX_W = 10;  // table index, 1024 per turn
  localparam int NCO_SIN_W = 12;  // quarter table entry, unsigned
  localparam int NCO_SIN_FRAC = 11;
  localparam int NCO_TRIG_W = NCO_SIN_W + 1;  // signed sine or cosine
  localparam int NCO_QUARTER = 1 << (NCO_IDX_W - 2);
  localparam int SMP_SHIFT = $clog2(SMP_PER_CLK);

  typedef logic [NCO_W-1:0] orm_phase_acc_t;
  typedef logic signed [FREQ_W-1:0] orm_freq_t;
  typedef logic [NCO_IDX_W-1:0] orm_nco_idx_t;
  typedef logic signed [NCO_TRIG_W-1:0] orm_trig_t;

  `include "orm_cfo_sin.svh"

  typedef logic [NCO_QUARTER-1:0][NCO_SIN_W-1:0] orm_quarter_t;

  // Q[r] and Q[256 - r] as two tables of 256 entries, so no read can leave them
  function automatic orm_quarter_t orm_quarter(input logic mirrored);
    orm_quarter_t entries;
    for (int r = 0; r < NCO_QUARTER; r++) begin
      entries[r] = mirrored ? NCO_SIN[NCO_QUARTER-r] : NCO_SIN[r];
    end
    return entries;
  endfunction

  localparam orm_quarter_t NCO_RISING = orm_quarter(1'b0);
  localparam orm_quarter_t NCO_FALLING = orm_quarter(1'b1);

  // ===========================================================================
  // Coarse estimate
  // ===========================================================================

  localparam int LAG_SHORT = 1;
  localparam int LAG_LONG = 8;
  localparam int LAG_RATIO_LOG = 3;  // LAG_LONG = 2^3 * LAG_SHORT
  localparam int CORR_W = 26;  // lag correlation, exact
  localparam int ANGLE_IN_W = 16;  // correlation scaled for the angle
  localparam int ANGLE_STEPS = 16;
  localparam int ANGLE_GUARD = 4;
  localparam int OMEGA_W = PHASE_W + LAG_RATIO_LOG + 1;
  localparam int OMEGA_SHIFT = NCO_W - PHASE_W - LAG_RATIO_LOG - 1;
  localparam int WEIGHT_W = 3;  // preamble weight component, -2 to 2
  localparam int CFO_APPLY_SEG = 4;  // segment of the superframe that takes the estimate
  localparam int PRE_BEAT_W = $clog2(PRE_BEATS);

  typedef logic signed [CORR_W-1:0] orm_corr_t;

  typedef struct packed {
    logic signed [WEIGHT_W-1:0] re;
    logic signed [WEIGHT_W-1:0] im;
  } orm_pre_weight_t;

  // conj(sum over q of c_q[n] conj(c_q[n - lag])) / 2 with corners at +-1
  function automatic orm_pre_weight_t orm_pre_weight(input int lag, input int n);
    orm_pre_weight_t weight;
    int              sum_re;
    int              sum_im;
    sum_re = 0;
    sum_im = 0;
    if (n >= lag) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        orm_corner_t now_c;
        orm_corner_t old_c;
        int          a_re;
        int          a_im;
        int          b_re;
        int          b_im;
        now_c  = orm_pre_corner(pol, n);
        old_c  = orm_pre_corner(pol, n - lag);
        a_re   = now_c.i_neg ? -1 : 1;
        a_im   = now_c.q_neg ? -1 : 1;
        b_re   = old_c.i_neg ? -1 : 1;
        b_im   = old_c.q_neg ? -1 : 1;
        sum_re = sum_re + a_re * b_re + a_im * b_im;
        sum_im = sum_im + a_im * b_re - a_re * b_im;
      end
    end
    weight.re = WEIGHT_W'(sum_re >>> 1);
    weight.im = WEIGHT_W'(-sum_im >>> 1);
    return weight;
  endfunction

  // ===========================================================================
  // Fine loop
  // ===========================================================================

  localparam int DRIFT_W = PHASE_W;
  localparam int FINE_KP_SHIFT = 2;
  localparam int FINE_KI_SHIFT = 4;
`ifdef ORM_REDUCED
  localparam int FINE_D = 10;
`else
  localparam int FINE_D = 14;
`endif

endpackage
