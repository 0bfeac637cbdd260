// =============================================================================
// orm_in_pkg.sv : input power and blanking formats
// =============================================================================

package orm_in_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Power formats
  // ===========================================================================

  localparam int PWR_W = 16;  // beat power and window mean
  localparam int SMP_PWR_W = 2 * RX_W;  // re^2 + im^2 of one sample
  localparam int PWR_GROUP = 4;  // samples summed in the first stage
  localparam int PWR_GROUPS = SMP_PER_CLK / PWR_GROUP;
  localparam int GROUP_PWR_W = SMP_PWR_W + $clog2(PWR_GROUP);
  localparam int BEAT_SUM_W = SMP_PWR_W + $clog2(SMP_PER_CLK);
  localparam int BEAT_SHIFT = $clog2(SMP_PER_CLK);
  localparam int WINDOW_LOG_W = 4;
  localparam int WINDOW_MAX = (1 << WINDOW_LOG_W) - 1;
  localparam int WINDOW_CNT_W = WINDOW_MAX;
  localparam int WINDOW_SUM_W = PWR_W + WINDOW_MAX;

  // ===========================================================================
  // Look-back
  // ===========================================================================

  // A dark run or a loss of signal entry flags up to LOOK_BACK - 1 beats
  // before the one that decides it, so the unit holds that many beats.
  localparam int BLANK_RUN_MAX = 16;
  localparam int LOOK_BACK = BLANK_RUN_MAX;
  localparam int HOLD_BEATS = LOOK_BACK - 1;
  localparam int BACK_W = $clog2(LOOK_BACK);
  localparam int RUN_W = $clog2(BLANK_RUN_MAX + 1);

  typedef logic [PWR_W-1:0] orm_pwr_t;

endpackage
