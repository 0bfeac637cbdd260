// =============================================================================
// orm_cfo_rot.sv : complex sample times conj(cos + j sin)
// =============================================================================

module orm_cfo_rot
  import orm_pkg::*;
  import orm_cfo_pkg::*;
#(
    parameter int IN_W  = RX_W,
    parameter int SHIFT = NCO_SIN_FRAC - DROT_FRAC
) (
    input  logic                     i_clk,
    input  logic signed   [IN_W-1:0] i_re,
    input  logic signed   [IN_W-1:0] i_im,
    input  orm_trig_t                i_sin,
    input  orm_trig_t                i_cos,
    output orm_drot_smp_t            o_smp
);

  localparam int PROD_W = IN_W + NCO_TRIG_W;
  localparam int SUM_W = PROD_W + 1;

  logic signed   [PROD_W-1:0] re_cos_r;
  logic signed   [PROD_W-1:0] im_sin_r;
  logic signed   [PROD_W-1:0] im_cos_r;
  logic signed   [PROD_W-1:0] re_sin_r;
  logic signed   [ SUM_W-1:0] sum_re;
  logic signed   [ SUM_W-1:0] sum_im;
  orm_drot_smp_t              smp_r;

  // ===========================================================================
  // Products
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    re_cos_r <= PROD_W'(i_re) * PROD_W'(i_cos);
    im_sin_r <= PROD_W'(i_im) * PROD_W'(i_sin);
    im_cos_r <= PROD_W'(i_im) * PROD_W'(i_cos);
    re_sin_r <= PROD_W'(i_re) * PROD_W'(i_sin);
  end

  // ===========================================================================
  // Sum, round and saturate
  // ===========================================================================

  assign sum_re = SUM_W'(re_cos_r) + SUM_W'(im_sin_r);
  assign sum_im = SUM_W'(im_cos_r) - SUM_W'(re_sin_r);

  always_ff @(posedge i_clk) begin
    smp_r.re <= DROT_W'(orm_round_sat(ARITH_W'(sum_re), SHIFT, DROT_W));
    smp_r.im <= DROT_W'(orm_round_sat(ARITH_W'(sum_im), SHIFT, DROT_W));
  end

  assign o_smp = smp_r;

endmodule
