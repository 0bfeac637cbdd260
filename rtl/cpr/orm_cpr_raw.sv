// =============================================================================
// orm_cpr_raw.sv : raw and check boundary phases by vectoring
// =============================================================================

module orm_cpr_raw
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  orm_cpr_set_t [         1:0] i_set,
    input  logic                        i_valid,
    input  logic signed  [  CORR_W-1:0] i_cr,
    input  logic signed  [  CORR_W-1:0] i_ci,
    input  logic         [ENERGY_W-1:0] i_energy,
    input  logic signed  [   MID_W-1:0] i_mr,
    input  logic signed  [   MID_W-1:0] i_mi,
    input  orm_cpr_bnd_t                i_bnd,
    output logic                        o_valid,
    output orm_phase_t                  o_phase,
    output orm_phase_t                  o_check,
    output logic                        o_present,
    output orm_cpr_bnd_t                o_bnd
);

  localparam int SHIFT_W    = $clog2(BCORR_W);
  localparam int CORDIC_LAT = VEC_STEPS + 2;
  localparam int SIDE_W     = 1 + $bits(orm_cpr_bnd_t);
  localparam int MPROD_W    = MID_W + WEIGHT_W + 1;
  localparam int PAIRS      = 2;
  localparam int PAIR_RAW   = 0;
  localparam int PAIR_CHECK = 1;

  typedef logic signed [BCORR_W-1:0] wide_t;

  // ===========================================================================
  // Boundary correlation with the middle pilot
  // ===========================================================================

  logic [ENERGY_W-1:0] energy_thr;
  logic                present;

  assign energy_thr = ENERGY_W'(i_set[i_bnd.bank].energy_thr) << ENERGY_THR_SHIFT;
  assign present    = (i_energy != '0) && (i_energy >= energy_thr);

  logic                     in_valid_r;
  logic signed [CORR_W-1:0] in_cr_r;
  logic signed [CORR_W-1:0] in_ci_r;
  logic signed [ MID_W-1:0] in_mr_r;
  logic signed [ MID_W-1:0] in_mi_r;
  logic        [WEIGHT_W:0] in_weight_r;
  logic                     in_use_r;
  logic        [SIDE_W-1:0] in_side_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_cr_r     <= i_cr;
      in_ci_r     <= i_ci;
      in_mr_r     <= i_mr;
      in_mi_r     <= i_mi;
      in_weight_r <= {1'b0, i_set[i_bnd.bank].mid_weight};
      in_use_r    <= i_bnd.mid && (i_set[i_bnd.bank].mid_weight != '0);
      in_side_r   <= {present, i_bnd};
    end
  end

  logic                      prod_valid_r;
  logic signed [ CORR_W-1:0] prod_cr_r;
  logic signed [ CORR_W-1:0] prod_ci_r;
  logic signed [MPROD_W-1:0] prod_mr_r;
  logic signed [MPROD_W-1:0] prod_mi_r;
  logic                      prod_use_r;
  logic        [ SIDE_W-1:0] prod_side_r;

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      prod_cr_r   <= in_cr_r;
      prod_ci_r   <= in_ci_r;
      prod_mr_r   <= signed'(in_weight_r) * in_mr_r;
      prod_mi_r   <= signed'(in_weight_r) * in_mi_r;
      prod_use_r  <= in_use_r;
      prod_side_r <= in_side_r;
    end
  end

  // The raw pair is the check pair itself unless a weighted middle pilot
  // joins it, so a zero weight leaves both phases equal bit for bit.
  logic               pair_valid_r;
  wide_t              pair_x_r     [PAIRS];
  wide_t              pair_y_r     [PAIRS];
  logic  [SIDE_W-1:0] pair_side_r;

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      if (prod_use_r) begin
        pair_x_r[PAIR_RAW] <= (wide_t'(prod_cr_r) <<< MID_SCALE) + wide_t'(prod_mr_r);
        pair_y_r[PAIR_RAW] <= (wide_t'(prod_ci_r) <<< MID_SCALE) + wide_t'(prod_mi_r);
      end else begin
        pair_x_r[PAIR_RAW] <= wide_t'(prod_cr_r);
        pair_y_r[PAIR_RAW] <= wide_t'(prod_ci_r);
      end
      pair_x_r[PAIR_CHECK] <= wide_t'(prod_cr_r);
      pair_y_r[PAIR_CHECK] <= wide_t'(prod_ci_r);
      pair_side_r          <= prod_side_r;
    end
  end

  // ===========================================================================
  // Shift into the vectoring width
  // ===========================================================================

  logic                norm_valid_r;
  wide_t               norm_x_r     [PAIRS];
  wide_t               norm_y_r     [PAIRS];
  logic  [SHIFT_W-1:0] norm_shift_r [PAIRS];
  logic  [ SIDE_W-1:0] norm_side_r;

  always_ff @(posedge i_clk) begin
    int length;
    int length_y;
    if (pair_valid_r) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        length   = orm_cpr_bit_len(pair_x_r[pair]);
        length_y = orm_cpr_bit_len(pair_y_r[pair]);
        if (length_y > length) begin
          length = length_y;
        end
        norm_x_r[pair]     <= pair_x_r[pair];
        norm_y_r[pair]     <= pair_y_r[pair];
        norm_shift_r[pair] <= (length > VEC_W - 1) ? SHIFT_W'(length - (VEC_W - 1)) : '0;
      end
      norm_side_r <= pair_side_r;
    end
  end

  logic                     vec_valid_r;
  logic signed [ VEC_W-1:0] vec_x_r     [PAIRS];
  logic signed [ VEC_W-1:0] vec_y_r     [PAIRS];
  logic        [SIDE_W-1:0] vec_side_r;

  always_ff @(posedge i_clk) begin
    if (norm_valid_r) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        vec_x_r[pair] <= VEC_W'(norm_x_r[pair] >>> norm_shift_r[pair]);
        vec_y_r[pair] <= VEC_W'(norm_y_r[pair] >>> norm_shift_r[pair]);
      end
      vec_side_r <= norm_side_r;
    end
  end

  // ===========================================================================
  // Vectoring
  // ===========================================================================

  logic       [PAIRS-1:0] cordic_valid;
  orm_phase_t             cordic_phase [PAIRS];

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    logic signed [VEC_W+1:0] magnitude;
    logic signed [VEC_W+1:0] residual;

    orm_cordic #(
        .ROTATE   (1'b0),
        .IN_W     (VEC_W),
        .OUT_W    (VEC_W + 2),
        .OUT_FRAC (0),
        .PHASE_W  (PHASE_W),
        .STEPS    (VEC_STEPS),
        .GAIN_COMP(1'b0)
    ) u_vector (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(vec_valid_r),
        .i_x    (vec_x_r[pair]),
        .i_y    (vec_y_r[pair]),
        .i_phase('0),
        .o_valid(cordic_valid[pair]),
        .o_x    (magnitude),
        .o_y    (residual),
        .o_phase(cordic_phase[pair])
    );

    logic unused_cordic;
    assign unused_cordic = ^{magnitude, residual};
  end

  // side data beside the CORDIC
  logic [SIDE_W-1:0] side_r[CORDIC_LAT];

  always_ff @(posedge i_clk) begin
    side_r[0] <= vec_side_r;
    for (int stage = 1; stage < CORDIC_LAT; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  assign o_valid = cordic_valid[PAIR_RAW];
  assign o_phase = cordic_phase[PAIR_RAW];
  assign o_check = cordic_phase[PAIR_CHECK];
  assign {o_present, o_bnd} = side_r[CORDIC_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r   <= 1'b0;
      prod_valid_r <= 1'b0;
      pair_valid_r <= 1'b0;
      norm_valid_r <= 1'b0;
      vec_valid_r  <= 1'b0;
    end else begin
      in_valid_r   <= i_valid;
      prod_valid_r <= in_valid_r;
      pair_valid_r <= prod_valid_r;
      norm_valid_r <= pair_valid_r;
      vec_valid_r  <= norm_valid_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam wide_t VEC_MAX = (wide_t'(1) <<< (VEC_W - 1)) - 1;
  localparam wide_t VEC_MIN = -(wide_t'(1) <<< (VEC_W - 1));

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_check
    ap_vector_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      norm_valid_r |->
          (norm_x_r[pair] >>> norm_shift_r[pair]) <= VEC_MAX &&
          (norm_x_r[pair] >>> norm_shift_r[pair]) >= VEC_MIN &&
          (norm_y_r[pair] >>> norm_shift_r[pair]) <= VEC_MAX &&
          (norm_y_r[pair] >>> norm_shift_r[pair]) >= VEC_MIN)
    else $error("orm_cpr_raw: vectoring input out of range");
  end

  ap_pairs_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_valid[PAIR_CHECK] == cordic_valid[PAIR_RAW])
  else $error("orm_cpr_raw: raw and check vectoring out of step");
`endif

endmodule
