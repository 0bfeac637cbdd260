// =============================================================================
// orm_tap_err.sv : pilot errors rotated back by the segment phase
// =============================================================================

module orm_tap_err
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    // link E
    input  logic                                                  i_rot_valid,
    input  orm_tag_t                                              i_rot_tag,
    input  orm_sym_vec_t                                          i_rot_x,
    input  orm_sym_vec_t                                          i_rot_y,
    // segment report and its training target
    input  logic                                                  i_rpt_valid,
    input  orm_seg_id_t                                           i_rpt_id,
    input  orm_trk_phase_t                                        i_rpt_phase,
    input  logic                                                  i_three_tap,
    input  logic signed    [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] i_taps,
    // rotated errors, ERR_LAT clocks after the report
    output logic                                                  o_valid,
    output orm_trk_err_t                                          o_err
);

  localparam int TRIPLE_W = TGT_W + 2;
  localparam int PROD_W = ERR_W + NCO_TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int ROUND_W = SUM_W + 1;
  localparam int QUOTIENT_W = ROUND_W - NCO_SIN_FRAC;
  localparam int IDX_SHIFT = PHASE_W - NCO_IDX_W;
  localparam logic [PHASE_W-1:0] IDX_HALF = PHASE_W'(1) << (IDX_SHIFT - 1);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic signed [QUOTIENT_W-1:0] quotient_t;

  localparam round_t ROUND_HALF = round_t'(1) <<< (NCO_SIN_FRAC - 1);

  function automatic orm_err_t err_of(input sum_t sum);
    round_t rounded;
    rounded = round_t'(sum) + ROUND_HALF;
    return ERR_W'(orm_tap_sat(TAP_WIDE_W'(quotient_t'(rounded >>> NCO_SIN_FRAC)), ERR_W));
  endfunction

  // ===========================================================================
  // Pilot symbols of the last beat
  // ===========================================================================

  orm_sym_t       pilot_sym_r  [NUM_POL] [TRK_POS];
  orm_pilot_run_t pilot_run_r  [NUM_POL];
  orm_seg_id_t    pilot_id_r;
  logic           pilot_held_r;

  always_ff @(posedge i_clk) begin
    if (i_rot_valid && i_rot_tag.last && !i_rot_tag.pre) begin
      for (int pos = 0; pos < TRK_POS; pos++) begin
        pilot_sym_r[POL_X][pos] <= i_rot_x[SYM_PER_CLK-TRK_POS+pos];
        pilot_sym_r[POL_Y][pos] <= i_rot_y[SYM_PER_CLK-TRK_POS+pos];
      end
      for (int pol = 0; pol < NUM_POL; pol++) begin
        pilot_run_r[pol] <= i_rot_tag.pilots[pol];
      end
      pilot_id_r <= orm_seg_id(i_rot_tag.epoch, i_rot_tag.seg);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_held_r <= 1'b0;
    end else if (i_rot_valid && i_rot_tag.last && !i_rot_tag.pre) begin
      pilot_held_r <= 1'b1;
    end else if (i_rpt_valid) begin
      pilot_held_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Target and error before rotation
  // ===========================================================================

  // three times each tracking tap, as the pilots sit at +-3
  logic signed [TRIPLE_W-1:0] triple[NUM_DIM][TGT_TAPS];

  always_comb begin
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int tap = 0; tap < TGT_TAPS; tap++) begin
        if (tap < TGT_TAPS - 1 || i_three_tap) begin
          triple[dim][tap] = 3 * TRIPLE_W'(signed'(i_taps[dim][tap]));
        end else begin
          triple[dim][tap] = '0;
        end
      end
    end
  end

  orm_trk_err_t raw_err;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int pos = 0; pos < TRK_POS; pos++) begin
        orm_cerr_t target;
        target = '0;
        // pilot t of the run is symbol 93 + t, and tap j meets symbol m - j
        for (int tap = 0; tap < TGT_TAPS; tap++) begin
          int pilot;
          pilot = pos + 1 - tap;
          if (pilot >= 0) begin
            orm_corner_t corner;
            corner = pilot_run_r[pol][pilot];
            target.re = corner.i_neg ? target.re - ERR_W'(triple[2*pol][tap]) :
                target.re + ERR_W'(triple[2*pol][tap]);
            target.im = corner.q_neg ? target.im - ERR_W'(triple[2*pol+1][tap]) :
                target.im + ERR_W'(triple[2*pol+1][tap]);
          end
        end
        raw_err[pol][pos].re = target.re - (ERR_W'(pilot_sym_r[pol][pos].re) <<< 1);
        raw_err[pol][pos].im = target.im - (ERR_W'(pilot_sym_r[pol][pos].im) <<< 1);
        // symbol 94 also needs data symbol 92 for the 3-tap target
        if (pos == 0 && i_three_tap) begin
          raw_err[pol][pos] = '0;
        end
      end
    end
  end

  orm_trk_err_t err_a_r;
  orm_nco_idx_t idx_a_r [TRK_POS];

  always_ff @(posedge i_clk) begin
    if (i_rpt_valid) begin
      err_a_r <= raw_err;
      for (int pos = 0; pos < TRK_POS; pos++) begin
        idx_a_r[pos] <= NCO_IDX_W'((i_rpt_phase[pos] + IDX_HALF) >> IDX_SHIFT);
      end
    end
  end

  // ===========================================================================
  // Rotation back by the symbol phase
  // ===========================================================================

  orm_trig_t    pos_sin  [TRK_POS];
  orm_trig_t    pos_cos  [TRK_POS];
  orm_trk_err_t err_b_r;

  for (genvar pos = 0; pos < TRK_POS; pos++) begin : g_pos
    orm_cfo_sincos u_sincos (
        .i_clk(i_clk),
        .i_idx(idx_a_r[pos]),
        .o_sin(pos_sin[pos]),
        .o_cos(pos_cos[pos])
    );
  end

  always_ff @(posedge i_clk) begin
    err_b_r <= err_a_r;
  end

  prod_t re_cos_r[NUM_POL][TRK_POS];
  prod_t im_sin_r[NUM_POL][TRK_POS];
  prod_t im_cos_r[NUM_POL][TRK_POS];
  prod_t re_sin_r[NUM_POL][TRK_POS];

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int pos = 0; pos < TRK_POS; pos++) begin
        re_cos_r[pol][pos] <= PROD_W'(err_b_r[pol][pos].re) * PROD_W'(pos_cos[pos]);
        im_sin_r[pol][pos] <= PROD_W'(err_b_r[pol][pos].im) * PROD_W'(pos_sin[pos]);
        im_cos_r[pol][pos] <= PROD_W'(err_b_r[pol][pos].im) * PROD_W'(pos_cos[pos]);
        re_sin_r[pol][pos] <= PROD_W'(err_b_r[pol][pos].re) * PROD_W'(pos_sin[pos]);
      end
    end
  end

  orm_trk_err_t err_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int pos = 0; pos < TRK_POS; pos++) begin
        err_r[pol][pos].re <= err_of(SUM_W'(re_cos_r[pol][pos]) - SUM_W'(im_sin_r[pol][pos]));
        err_r[pol][pos].im <= err_of(SUM_W'(im_cos_r[pol][pos]) + SUM_W'(re_sin_r[pol][pos]));
      end
    end
  end

  // ===========================================================================
  // Valid
  // ===========================================================================

  logic [ERR_LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ERR_LAT-2:0], i_rpt_valid};
    end
  end

  assign o_valid = valid_r[ERR_LAT-1];
  assign o_err   = err_r;

  // only the position and pilot fields of the tag are read
  logic unused_tag;
  assign unused_tag = ^i_rot_tag;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_report_after_pilots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rpt_valid |-> pilot_held_r && pilot_id_r == i_rpt_id)
  else $error("orm_tap_err: report without the last beat of its segment");
`endif

endmodule
