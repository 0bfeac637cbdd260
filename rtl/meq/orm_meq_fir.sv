// =============================================================================
// orm_meq_fir.sv : one equalized symbol from two polarizations
// =============================================================================

module orm_meq_fir
  import orm_pkg::*;
  import orm_meq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_load,
    input  orm_fir_in_t [NUM_POL-1:0] i_x,
    input  orm_fir_t    [NUM_POL-1:0] i_h,
    output orm_sym_t                  o_y
);

  localparam int TERMS = NUM_POL * FIR_TAPS;
  localparam int GROUP_TERMS = (TERMS + FIR_GROUPS - 1) / FIR_GROUPS;

  typedef logic signed [FIR_PROD_W-1:0] prod_t;
  typedef logic signed [FIR_GROUP_W-1:0] group_t;
  typedef logic signed [FIR_SUM_W-1:0] sum_t;

  // ===========================================================================
  // Input samples
  // ===========================================================================

  // Each filter keeps its own copy of its window samples to keep the fanout
  // of a sample register within the multipliers that use it.
  orm_fir_in_t [NUM_POL-1:0] x_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      x_r <= i_x;
    end
  end

  // ===========================================================================
  // Real products
  // ===========================================================================

  // The four real products of a term get their own registers, and the
  // complex combination is left to the group sums, to keep the tap fanout
  // and the product carry chain in separate clocks.
  prod_t rr_r[TERMS];
  prod_t ii_r[TERMS];
  prod_t ri_r[TERMS];
  prod_t ir_r[TERMS];

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        orm_tap_t      h;
        orm_drot_smp_t x;
        h = i_h[pol][tap];
        x = x_r[pol][tap];
        rr_r[pol*FIR_TAPS+tap] <= FIR_PROD_W'(h.re) * FIR_PROD_W'(x.re);
        ii_r[pol*FIR_TAPS+tap] <= FIR_PROD_W'(h.im) * FIR_PROD_W'(x.im);
        ri_r[pol*FIR_TAPS+tap] <= FIR_PROD_W'(h.re) * FIR_PROD_W'(x.im);
        ir_r[pol*FIR_TAPS+tap] <= FIR_PROD_W'(h.im) * FIR_PROD_W'(x.re);
      end
    end
  end

  // ===========================================================================
  // Group sums
  // ===========================================================================

  group_t group_re_r[FIR_GROUPS];
  group_t group_im_r[FIR_GROUPS];

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < FIR_GROUPS; group++) begin
      group_t sum_re;
      group_t sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int term = group * GROUP_TERMS; term < (group + 1) * GROUP_TERMS; term++) begin
        if (term < TERMS) begin
          sum_re = sum_re + FIR_GROUP_W'(rr_r[term]) - FIR_GROUP_W'(ii_r[term]);
          sum_im = sum_im + FIR_GROUP_W'(ri_r[term]) + FIR_GROUP_W'(ir_r[term]);
        end
      end
      group_re_r[group] <= sum_re;
      group_im_r[group] <= sum_im;
    end
  end

  // ===========================================================================
  // Total with rounding constant
  // ===========================================================================

  localparam sum_t HALF = sum_t'(1) <<< (FIR_SHIFT - 1);

  sum_t total_re_r;
  sum_t total_im_r;

  always_ff @(posedge i_clk) begin
    sum_t sum_re;
    sum_t sum_im;
    sum_re = HALF;
    sum_im = HALF;
    for (int group = 0; group < FIR_GROUPS; group++) begin
      sum_re = sum_re + FIR_SUM_W'(group_re_r[group]);
      sum_im = sum_im + FIR_SUM_W'(group_im_r[group]);
    end
    total_re_r <= sum_re;
    total_im_r <= sum_im;
  end

  // ===========================================================================
  // Shift and saturate
  // ===========================================================================

  orm_sym_t y_r;

  always_ff @(posedge i_clk) begin
    y_r.re <= SYM_W'(orm_sat(ARITH_W'(total_re_r >>> FIR_SHIFT), SYM_W));
    y_r.im <= SYM_W'(orm_sat(ARITH_W'(total_im_r >>> FIR_SHIFT), SYM_W));
  end

  assign o_y = y_r;

endmodule
