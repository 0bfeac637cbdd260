// =============================================================================
// orm_meq_pkg.sv : equalizer window, arithmetic widths and initial taps
// =============================================================================

package orm_meq_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Window
  // ===========================================================================

  localparam int FIR_CENTRE = FIR_TAPS / 2;  // tap 5 meets sample 2m
  localparam int FIR_TAIL = FIR_CENTRE;  // samples kept from the beat before
  localparam int FIR_HEAD = FIR_CENTRE - 1;  // samples needed from the beat after
  localparam int WIN_SMP = FIR_TAIL + SMP_PER_CLK + FIR_HEAD;

  typedef orm_drot_smp_t [WIN_SMP-1:0] orm_meq_win_t;
  typedef orm_drot_smp_t [FIR_TAPS-1:0] orm_fir_in_t;  // index k holds x[2m + 5 - k]

  // regressor of pilot symbols 94 and 95, samples 183 to 195 of the segment
  localparam int RGR_SMP = FIR_TAPS + 2;

  typedef orm_drot_smp_t [RGR_SMP-1:0] orm_rgr_win_t;

  // window index of tap k for output symbol m
  function automatic int orm_win_index(input int sym, input int tap);
    return 2 * sym + FIR_TAIL + FIR_CENTRE - tap;
  endfunction

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  localparam int FIR_PROD_W = TAP_W + DROT_W;
  localparam int FIR_CPLX_W = FIR_PROD_W + 1;  // re or im of one complex product
  localparam int FIR_GROUPS = 6;
  localparam int FIR_GROUP_W = FIR_CPLX_W + 3;  // up to 4 terms
  localparam int FIR_SUM_W = FIR_GROUP_W + 2;
  localparam int FIR_SHIFT = TAP_FRAC + DROT_FRAC - SYM_FRAC;
  localparam int FIR_LATENCY = 4;

  // ===========================================================================
  // Initial tap set
  // ===========================================================================

  localparam int INIT_CENTRE = 1 << (TAP_FRAC - 3);  // 0.125

  function automatic orm_tap_set_t orm_tap_init();
    orm_tap_set_t taps;
    taps = '0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      taps[pol][pol][FIR_CENTRE].re = TAP_W'(INIT_CENTRE);
    end
    return taps;
  endfunction

endpackage
