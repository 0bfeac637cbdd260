// =============================================================================
// orm_frm_pkg.sv : framer correlator formats and depths
// =============================================================================

package orm_frm_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Correlator formats
  // ===========================================================================

  localparam int DIFF_W = 2 * RX_W + 2;  // exact differential product
  localparam int EPWR_W = 2 * RX_W + 1;  // exact symbol power, both polarizations
  localparam int CORR_SHIFT = 6;
  localparam int Z_W = DIFF_W - CORR_SHIFT;  // rounded differential product
  localparam int E_W = EPWR_W - CORR_SHIFT;  // rounded symbol power
  localparam int CORR_GROUP = 8;  // preamble symbols per partial sum
  localparam int CORR_GROUPS = PRE_SYM / CORR_GROUP;
  localparam int GROUP_W = Z_W + 4;
  localparam int CORR_W = 18;
  localparam int QPWR_W = 17;
  localparam int CSQ_W = 2 * CORR_W - 2;  // |CR|, |CI| stay below 2^17
  localparam int METRIC_W = CSQ_W + 1;
  localparam int QSQ_W = 2 * QPWR_W - 1;  // Q is at most 2^16
  localparam int THR_W = 8;
  localparam int THR_FRAC = 8;
  localparam int LIMIT_W = QSQ_W + THR_W;
  localparam int SCALED_W = METRIC_W + THR_FRAC;

  typedef logic signed [Z_W-1:0] orm_z_t;
  typedef logic [E_W-1:0] orm_e_t;
  typedef logic signed [CORR_W-1:0] orm_corr_t;
  typedef logic [QPWR_W-1:0] orm_qpwr_t;
  typedef logic [METRIC_W-1:0] orm_metric_t;

  typedef struct packed {
    orm_corr_t re;
    orm_corr_t im;
  } orm_corr_pair_t;

  // ===========================================================================
  // Depths in valid beats
  // ===========================================================================

  localparam int HIST_BEATS = PRE_BEATS + 1;  // symbols of one candidate window
  localparam int CORR_STAGES = 6;  // partials to peak flags
  localparam int CORR_DEPTH = PRE_BEATS + CORR_STAGES;  // first beat of a window to its flags
  // The gate must see every beat of a segment to mark its quality
  localparam int GATE_DEPTH = (CORR_DEPTH > SEG_BEATS) ? CORR_DEPTH : SEG_BEATS;
  localparam int FLAG_DELAY = GATE_DEPTH - CORR_DEPTH;
  localparam int FRM_DEPTH = GATE_DEPTH + 1;
  localparam int OFFSET_W = (SYM_PER_CLK > 1) ? $clog2(SYM_PER_CLK) : 1;
  localparam int PILOT_RUN_W = 8;

  // Pilot checks take effect PCHK_UNITS units after their segment, with the
  // units of four superframes numbered in a ring of UNIT_RING.
`ifdef ORM_REDUCED
  localparam int PCHK_UNITS = 10;
`else
  localparam int PCHK_UNITS = 16;
`endif
  localparam int PCHK_DEPTH = 16;
  localparam int SF_UNITS   = SEG_PER_SF + 1;
  localparam int UNIT_RING  = SF_UNITS * (1 << EPOCH_W);
  localparam int UNIT_W     = $clog2(UNIT_RING);

  typedef logic [UNIT_W-1:0] orm_unit_idx_t;

  // state of the sync gate and position of its next beat
  typedef struct packed {
    logic                 active;
    logic                 locked;
    logic                 pre;
    logic [BEAT_W-1:0]    beat;
    logic [SEG_IDX_W-1:0] seg;
    logic [EPOCH_W-1:0]   epoch;
  } orm_gate_t;

  typedef logic [OFFSET_W-1:0] orm_offset_t;

  // ===========================================================================
  // Preamble reference
  // ===========================================================================

  // Real and imaginary part of (d_X[k] + d_Y[k]) / 18, each from -2 to 2
  function automatic int pre_ref_re(input int k);
    int sum;
    orm_corner_t now;
    orm_corner_t prior;
    sum = 0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      now   = orm_pre_corner(pol, k);
      prior = orm_pre_corner(pol, k - 1);
      sum += ((now.i_neg == prior.i_neg) ? 1 : -1) + ((now.q_neg == prior.q_neg) ? 1 : -1);
    end
    return sum / 2;
  endfunction

  function automatic int pre_ref_im(input int k);
    int sum;
    orm_corner_t now;
    orm_corner_t prior;
    sum = 0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      now   = orm_pre_corner(pol, k);
      prior = orm_pre_corner(pol, k - 1);
      sum += ((now.q_neg == prior.i_neg) ? 1 : -1) - ((now.i_neg == prior.q_neg) ? 1 : -1);
    end
    return sum / 2;
  endfunction

endpackage
