// =============================================================================
// orm_tgt.sv : target sets, noise variance and metric scale
// =============================================================================

module orm_tgt
  import orm_pkg::*;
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
    output orm_tgt_set_t [1:0] o_tgt_bank
);

  localparam int MANT_W    = 16;
  localparam int MANT_FRAC = MANT_W - 1;
  localparam int EXP_W     = $clog2(NVAR_W);
  localparam int RECIP_LAT = 5;
  localparam int GAIN_W    = 8;
  localparam int PROD_W    = GAIN_W + MANT_W;
  localparam int WIDE_W    = PROD_W + 8;

  // S = bm_gain / (2 nvar) = bm_gain * 2^21 / nvar in integer units
  localparam int SCALE_SHIFT = SCALE_FRAC + NVAR_FRAC - 1 - MANT_FRAC;

  // The least-squares solver is not built. Its inputs are kept on the port
  // list so the link to the rotated beats is wired.
  logic unused_rot;
  assign unused_rot = ^{i_rot_valid, i_rot_tag, i_rot_x, i_rot_y};

  // only the target fields of the configuration and tag are read here
  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_tag};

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

  // ===========================================================================
  // Taps and state count
  // ===========================================================================

  logic                                               three_tap;
  logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] taps;

  always_comb begin
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      if (i_cfg.tgt_ls_mode) begin
        three_tap = i_cfg.train_three_tap;
        taps[dim] = i_cfg.train_h;
      end else begin
        three_tap = i_cfg.tgt_three_tap;
        taps[dim] = i_cfg.tgt_h[dim];
      end
      if (!three_tap) begin
        taps[dim][TGT_TAPS-1] = '0;
      end
    end
  end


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
        .i_value(i_cfg.tgt_nvar[dim]),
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

  logic                           prod_valid_r;
  logic                           prod_bank_r;
  logic [NUM_DIM-1:0][PROD_W-1:0] prod_r;
  logic [NUM_DIM-1:0][ EXP_W-1:0] prod_exp_r;
  logic [NUM_DIM-1:0]             prod_zero_r;

  always_ff @(posedge i_clk) begin
    if (recip_valid[0]) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        prod_r[dim] <= PROD_W'(side_gain_r[RECIP_LAT-1]) * PROD_W'(recip_mant[dim]);
      end
      prod_exp_r  <= recip_exp;
      prod_zero_r <= recip_zero;
      prod_bank_r <= side_bank_r[RECIP_LAT-1];
    end
  end

  // round half up on a right shift
  function automatic logic [WIDE_W-1:0] shifted(input logic [PROD_W-1:0] product,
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
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_reciprocals_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid == {NUM_DIM{recip_valid[0]}})
  else $error("orm_tgt: reciprocals out of step");

  // a new epoch starts on the first beat of a preamble or segment
  ap_load_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_tag.first)
  else $error("orm_tgt: epoch changes inside a unit");
`endif

endmodule
