// =============================================================================
// orm_tgt.sv : target sets, noise variance and metric scale
// =============================================================================

module orm_tgt
  import orm_pkg::*;
  import orm_tgt_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  orm_cfg_t           i_cfg,
    input  logic               i_valid,
    input  orm_tag_t           i_tag,
    input  logic               i_rot_valid,
    input  orm_tag_t           i_rot_tag,
    input  orm_sym_vec_t       i_rot_x,
    input  orm_sym_vec_t       i_rot_y,
    input  logic               i_acq_good,
    output orm_tgt_set_t [1:0] o_tgt_bank,
    output orm_trk_tgt_t [1:0] o_trk_bank,
    output logic               o_ev_fail
);

  localparam int MANT_W      = 16;
  localparam int MANT_FRAC   = MANT_W - 1;
  localparam int EXP_W       = $clog2(NVAR_W);
  localparam int RECIP_LAT   = 5;
  localparam int GAIN_W      = 8;
  localparam int GAIN_PROD_W = GAIN_W + MANT_W;
  localparam int WIDE_W      = GAIN_PROD_W + 8;
  localparam int SOLVE_W     = $clog2(LS_SOLVE_MAX + 2);

  // S = bm_gain / (2 nvar) = bm_gain * 2^21 / nvar in integer units
  localparam int SCALE_SHIFT = SCALE_FRAC + NVAR_FRAC - 1 - MANT_FRAC;

  // ===========================================================================
  // Load of a set
  // ===========================================================================

  logic [EPOCH_W-1:0] prev_epoch_r;
  logic               load;
  logic               load_bank;
  logic [        1:0] init_r;
  logic               issue;
  logic               issue_bank;

  assign load       = i_valid && ((i_tag.pre && i_tag.first) || (i_tag.epoch != prev_epoch_r));
  assign load_bank  = i_tag.epoch[0];

  // after reset both scales are computed, one set a clock, unless a beat loads
  assign issue      = i_rst_n && (load || (init_r != 2'b00));
  assign issue_bank = load ? load_bank : !init_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_epoch_r <= '0;
      init_r       <= 2'b11;
    end else begin
      if (i_valid) begin
        prev_epoch_r <= i_tag.epoch;
      end
      if (!load) begin
        init_r[issue_bank] <= 1'b0;
      end else begin
        init_r[load_bank] <= 1'b0;
      end
    end
  end

  // mode and state count of each loaded epoch, for the fit
  logic [1:0] ls_bank_r;
  logic [1:0] three_bank_r;

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      if (!i_rst_n || (load && load_bank == 1'(bank))) begin
        ls_bank_r[bank]    <= i_cfg.tgt_ls_mode;
        three_bank_r[bank] <= i_cfg.tgt_three_tap;
      end
    end
  end

  // ===========================================================================
  // Acquisition since the previous load
  // ===========================================================================

  logic acq_good_r;
  logic acq_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_good_r <= 1'b0;
      acq_seen_r <= 1'b0;
    end else begin
      acq_good_r <= i_acq_good;
      acq_seen_r <= (acq_seen_r && !load) || (i_acq_good && !acq_good_r);
    end
  end

  // ===========================================================================
  // Fit and solver
  // ===========================================================================

  logic         fit_close;
  orm_fit_t     fit;
  logic         solve_busy;
  logic         solve_done;
  logic         solve_solved;
  orm_fit_set_t solve_set;

  orm_tgt_acc u_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ls_bank   (ls_bank_r),
      .i_three_bank(three_bank_r),
      .i_valid     (i_rot_valid),
      .i_tag       (i_rot_tag),
      .i_x         (i_rot_x),
      .i_y         (i_rot_y),
      .o_close     (fit_close),
      .o_fit       (fit)
  );

  orm_tgt_solve u_solve (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (fit_close),
      .i_fit   (fit),
      .o_busy  (solve_busy),
      .o_done  (solve_done),
      .o_solved(solve_solved),
      .o_set   (solve_set)
  );

  assign o_ev_fail = solve_done && !solve_solved;

  // ===========================================================================
  // Solved sets by epoch bit, and the fitted set held for loads
  // ===========================================================================

  logic         [1:0] slot_valid_r;
  orm_fit_set_t       slot_r       [2];
  logic               held_valid_r;
  orm_fit_set_t       held_r;
  logic               slot_hit;

  // the slot of epoch bit e[0] holds the fit of epoch e - 2
  assign slot_hit = slot_valid_r[load_bank] && slot_r[load_bank].epoch == i_tag.epoch - EPOCH_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      held_valid_r <= 1'b0;
    end else begin
      if (solve_done && solve_solved) begin
        slot_valid_r[solve_set.epoch[0]] <= 1'b1;
      end
      if (load) begin
        slot_valid_r[load_bank] <= 1'b0;
        if (!i_cfg.tgt_ls_mode || acq_seen_r) begin
          held_valid_r <= 1'b0;
        end else if (slot_hit) begin
          held_valid_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (solve_done && solve_solved) begin
      slot_r[solve_set.epoch[0]] <= solve_set;
    end
    if (load && i_cfg.tgt_ls_mode && !acq_seen_r && slot_hit) begin
      held_r <= slot_r[load_bank];
    end
  end

  // ===========================================================================
  // Taps, state count and noise variance of a load
  // ===========================================================================

  logic                                                fitted;
  orm_fit_set_t                                        fitted_set;
  logic                                                three_tap;
  logic signed  [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] taps;
  logic         [NUM_DIM-1:0][  NVAR_W-1:0]            load_nvar;

  always_comb begin
    fitted     = 1'b0;
    fitted_set = held_r;
    if (i_cfg.tgt_ls_mode && !acq_seen_r && slot_hit) begin
      fitted     = 1'b1;
      fitted_set = slot_r[load_bank];
    end else if (i_cfg.tgt_ls_mode && !acq_seen_r && held_valid_r) begin
      fitted = 1'b1;
    end
    // during reset the fields of the committed set
    if (!i_rst_n || !load) begin
      fitted = 1'b0;
    end

    load_nvar = i_cfg.tgt_nvar;
    if (fitted) begin
      three_tap = fitted_set.three_tap;
      taps      = fitted_set.h;
      load_nvar = fitted_set.nvar;
    end else if (i_cfg.tgt_ls_mode) begin
      three_tap = i_cfg.train_three_tap;
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        taps[dim] = i_cfg.train_h;
      end
    end else begin
      three_tap = i_cfg.tgt_three_tap;
      taps      = i_cfg.tgt_h;
    end
    if (!three_tap) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        taps[dim][TGT_TAPS-1] = '0;
      end
    end
  end

  // only the target fields of the configuration and tag are read here
  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_tag, fitted_set.epoch};

  // ===========================================================================
  // Scale by reciprocal of the noise variance
  // ===========================================================================

  logic [NUM_DIM-1:0]             recip_valid;
  logic [NUM_DIM-1:0][MANT_W-1:0] recip_mant;
  logic [NUM_DIM-1:0][ EXP_W-1:0] recip_exp;
  logic [NUM_DIM-1:0]             recip_zero;

  for (genvar dim = 0; dim < NUM_DIM; dim++) begin : g_recip
    orm_recip #(
        .IN_W      (NVAR_W),
        .MANT_W    (MANT_W),
        .TABLE_BITS(8),
        .STEPS     (1)
    ) u_recip (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(issue),
        .i_value(load_nvar[dim]),
        .o_valid(recip_valid[dim]),
        .o_mant (recip_mant[dim]),
        .o_exp  (recip_exp[dim]),
        .o_zero (recip_zero[dim])
    );
  end

  // bank and gain beside the reciprocals
  logic [RECIP_LAT-1:0] side_bank_r;
  logic [   GAIN_W-1:0] side_gain_r [RECIP_LAT];

  always_ff @(posedge i_clk) begin
    side_bank_r    <= {side_bank_r[RECIP_LAT-2:0], issue_bank};
    side_gain_r[0] <= i_cfg.bm_gain;
    for (int stage = 1; stage < RECIP_LAT; stage++) begin
      side_gain_r[stage] <= side_gain_r[stage-1];
    end
  end

  logic                                prod_valid_r;
  logic                                prod_bank_r;
  logic [NUM_DIM-1:0][GAIN_PROD_W-1:0] prod_r;
  logic [NUM_DIM-1:0][      EXP_W-1:0] prod_exp_r;
  logic [NUM_DIM-1:0]                  prod_zero_r;

  always_ff @(posedge i_clk) begin
    if (recip_valid[0]) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        prod_r[dim] <= GAIN_PROD_W'(side_gain_r[RECIP_LAT-1]) * GAIN_PROD_W'(recip_mant[dim]);
      end
      prod_exp_r  <= recip_exp;
      prod_zero_r <= recip_zero;
      prod_bank_r <= side_bank_r[RECIP_LAT-1];
    end
  end

  // round half up on a right shift
  function automatic logic [WIDE_W-1:0] shifted(input logic [GAIN_PROD_W-1:0] product,
                                                input logic [EXP_W-1:0] exponent);
    int shift;
    shift = SCALE_SHIFT - int'(exponent);
    if (shift >= 0) begin
      return WIDE_W'(product) << shift;
    end
    return (WIDE_W'(product) + (WIDE_W'(1) << (-shift - 1))) >> (-shift);
  endfunction

  logic                           wide_valid_r;
  logic                           wide_bank_r;
  logic [NUM_DIM-1:0][WIDE_W-1:0] wide_r;

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        wide_r[dim] <= prod_zero_r[dim] ? '1 : shifted(prod_r[dim], prod_exp_r[dim]);
      end
      wide_bank_r <= prod_bank_r;
    end
  end

  // ===========================================================================
  // Sets
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      if (!i_rst_n || (load && load_bank == 1'(bank))) begin
        o_tgt_bank[bank].three_tap <= three_tap;
        for (int dim = 0; dim < NUM_DIM; dim++) begin
          o_tgt_bank[bank].dim[dim].h <= taps[dim];
        end
      end
      if (wide_valid_r && wide_bank_r == 1'(bank)) begin
        for (int dim = 0; dim < NUM_DIM; dim++) begin
          o_tgt_bank[bank].dim[dim].scale <=
              (wide_r[dim] > WIDE_W'({SCALE_W{1'b1}})) ? '1 : SCALE_W'(wide_r[dim]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      wide_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= recip_valid[0];
      wide_valid_r <= prod_valid_r;
    end
  end

  // ===========================================================================
  // Tracking targets
  // ===========================================================================

  localparam int MONIC_EXP_W = $clog2(LEAD_W);
  localparam int MONIC_PROD_W = TGT_W + MANT_W + 1;
  localparam int MONIC_SHIFT = MANT_FRAC - TGT_FRAC;
  localparam int TAP_DELAY = TRK_TGT_LAT - 2;  // reciprocal, then product and quotient

  typedef logic signed [TGT_TAPS-1:0][TGT_W-1:0] dim_taps_t;
  typedef logic signed [MONIC_PROD_W-1:0] monic_prod_t;

  logic        [    NUM_DIM-1:0] monic_valid [2];
  dim_taps_t                     monic_taps_r[2][NUM_DIM][TAP_DELAY + 1];
  logic                          monic_three_r[2]         [TAP_DELAY + 1];
  logic        [     MANT_W-1:0] monic_mant  [2][NUM_DIM];
  logic        [MONIC_EXP_W-1:0] monic_exp   [2][NUM_DIM];
  monic_prod_t                   product_r   [2][NUM_DIM][TGT_TAPS - 1];
  logic        [MONIC_EXP_W-1:0] product_exp_r[2][NUM_DIM];
  logic                          product_keep_r[2][NUM_DIM];

  // Every clock from the sets of clock t - TRK_TGT_LAT: the reciprocal reads
  // the set directly, and the taps wait beside it. The reciprocal takes no
  // input in reset, where it would give no result.
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      monic_three_r[bank][0] <= o_tgt_bank[bank].three_tap;
      for (int stage = 1; stage <= TAP_DELAY; stage++) begin
        monic_three_r[bank][stage] <= monic_three_r[bank][stage-1];
      end
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        monic_taps_r[bank][dim][0] <= o_tgt_bank[bank].dim[dim].h;
        for (int stage = 1; stage <= TAP_DELAY; stage++) begin
          monic_taps_r[bank][dim][stage] <= monic_taps_r[bank][dim][stage-1];
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_monic_bank
    for (genvar dim = 0; dim < NUM_DIM; dim++) begin : g_monic_dim
      logic monic_zero;

      orm_recip #(
          .IN_W      (LEAD_W),
          .MANT_W    (MANT_W),
          .TABLE_BITS(8),
          .STEPS     (1)
      ) u_lead_recip (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(i_rst_n),
          .i_value(LEAD_W'(o_tgt_bank[bank].dim[dim].h[0])),
          .o_valid(monic_valid[bank][dim]),
          .o_mant (monic_mant[bank][dim]),
          .o_exp  (monic_exp[bank][dim]),
          .o_zero (monic_zero)
      );

      logic unused_zero;
      assign unused_zero = monic_zero;
    end
  end

  // products, then the rounded quotient
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        dim_taps_t taps_in;
        taps_in = monic_taps_r[bank][dim][TAP_DELAY-1];
        product_exp_r[bank][dim]  <= monic_exp[bank][dim];
        product_keep_r[bank][dim] <= signed'(taps_in[0]) < signed'(TGT_W'(MONIC_MIN));
        for (int tap = 1; tap < TGT_TAPS; tap++) begin
          product_r[bank][dim][tap-1] <= MONIC_PROD_W'(signed'(taps_in[tap])) *
              signed'(MONIC_PROD_W'(monic_mant[bank][dim]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      o_trk_bank[bank].three_tap <= monic_three_r[bank][TAP_DELAY];
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        o_trk_bank[bank].c[dim][0] <= TGT_W'(MONIC_ONE);
        for (int tap = 1; tap < TGT_TAPS; tap++) begin
          o_trk_bank[bank].c[dim][tap] <= TGT_W'(orm_round_sat(
              ARITH_W'(product_r[bank][dim][tap-1]),
              MONIC_SHIFT + int'(product_exp_r[bank][dim]),
              TGT_W
          ));
        end
        if (product_keep_r[bank][dim]) begin
          o_trk_bank[bank].c[dim] <= monic_taps_r[bank][dim][TAP_DELAY];
        end
      end
    end
  end

  logic unused_monic_valid;
  assign unused_monic_valid = ^{monic_valid[0], monic_valid[1]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (TAP_DELAY == RECIP_LAT)
    else $fatal(1, "orm_tgt: tracking target latency does not match the reciprocal");
  end

  ap_reciprocals_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid == {NUM_DIM{recip_valid[0]}})
  else $error("orm_tgt: reciprocals out of step");

  // a new epoch starts on the first beat of a preamble or segment
  ap_load_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_tag.first)
  else $error("orm_tgt: epoch changes inside a unit");

  logic [SOLVE_W-1:0] solve_clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || fit_close) begin
      solve_clocks_r <= '0;
    end else if (solve_busy && solve_clocks_r <= SOLVE_W'(LS_SOLVE_MAX)) begin
      solve_clocks_r <= solve_clocks_r + 1'b1;
    end
  end

  ap_solve_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      solve_busy |-> solve_clocks_r <= SOLVE_W'(LS_SOLVE_MAX))
  else $error("orm_tgt: least-squares solve too slow");

  // A fit is late when a load of its epoch bit follows the load of its own
  // epoch on or before the clock of its slot write. That happens when a
  // stream stops early in a superframe and the next one starts at once.
  logic [        1:0] loaded_r;
  logic [EPOCH_W-1:0] loaded_epoch_r[2];
  logic               solved;
  logic               solved_bank;
  logic               solved_late;
  logic [        1:0] fresh_r;
  logic [        1:0] late_r;

  assign solved      = solve_done && solve_solved;
  assign solved_bank = solve_set.epoch[0];
  assign solved_late = (loaded_r[solved_bank] && loaded_epoch_r[solved_bank] != solve_set.epoch)
      || (load && load_bank == solved_bank);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
      fresh_r  <= '0;
      late_r   <= '0;
    end else begin
      if (solved) begin
        fresh_r[solved_bank] <= !solved_late;
        late_r[solved_bank]  <= solved_late;
      end
      if (load) begin
        loaded_r[load_bank]       <= 1'b1;
        loaded_epoch_r[load_bank] <= i_tag.epoch;
        fresh_r[load_bank]        <= 1'b0;
      end
    end
  end

  ap_fit_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && fresh_r[load_bank] |-> slot_hit)
  else $error("orm_tgt: fit solved before the load of its epoch bit not found by it");

  ap_late_fit_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && slot_hit |-> !late_r[load_bank])
  else $error("orm_tgt: fit solved after the load of its epoch bit found by a later load");

  cp_late_fit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) solved && solved_late);

  cp_write_on_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      solved && load && load_bank == solved_bank);
`endif

endmodule
