// =============================================================================
// orm_bcjr_bm.sv : branch metrics of one trellis step
// =============================================================================

module orm_bcjr_bm
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                            i_clk,
    input  logic signed      [   SYM_W-1:0] i_sample,
    input  orm_bcjr_sh_t     [TGT_TAPS-1:0] i_sh,
    input  logic             [ SCALE_W-1:0] i_scale,
    input  orm_bcjr_vtable_t                i_vconst,
    output orm_bcjr_bm_vec_t                o_bm
);

  // ===========================================================================
  // Stage 1: P^2 and P S H[i] in two halves
  // ===========================================================================

  // The wide products are split over two stages to meet the clock.
  localparam int SH_LOW_W = SH_W / 2;
  localparam int SH_HIGH_W = SH_W - SH_LOW_W;
  localparam int SCALE_LOW_W = SCALE_W / 2;
  localparam int SCALE_HIGH_W = SCALE_W - SCALE_LOW_W;

  logic signed  [     P_W-1:0]                    p;
  orm_bcjr_sh_t [TGT_TAPS-1:0]                    sh_r;
  logic         [ SCALE_W-1:0]                    scale_r;
  logic         [   PSQ_W-1:0]                    psq_r;
  logic signed  [TGT_TAPS-1:0][   P_W+SH_LOW_W:0] prod_low_r;
  logic signed  [TGT_TAPS-1:0][P_W+SH_HIGH_W-1:0] prod_high_r;

  assign p = {i_sample, 1'b0};

  // Local copies of the segment constants keep their fan-out inside the
  // recursion. They change only between runs.
  always_ff @(posedge i_clk) begin
    sh_r    <= i_sh;
    scale_r <= i_scale;
  end

  always_ff @(posedge i_clk) begin
    psq_r <= PSQ_W'(p * p);
    for (int i = 0; i < TGT_TAPS; i++) begin
      prod_low_r[i]  <= (P_W + SH_LOW_W + 1)'(p * signed'({1'b0, sh_r[i][SH_LOW_W-1:0]}));
      prod_high_r[i] <= (P_W + SH_HIGH_W)'(p * signed'(sh_r[i][SH_W-1:SH_LOW_W]));
    end
  end

  // ===========================================================================
  // Stage 2: halves of S P^2 and P S H[i] joined
  // ===========================================================================

  logic           [ SCALE_LOW_W+PSQ_W-1:0] spsq_low_r;
  logic           [SCALE_HIGH_W+PSQ_W-1:0] spsq_high_r;
  orm_bcjr_term_t [          TGT_TAPS-1:0] prod_low;
  orm_bcjr_term_t [          TGT_TAPS-1:0] prod_high;
  orm_bcjr_term_t [          TGT_TAPS-1:0] single_r;

  always_comb begin
    for (int i = 0; i < TGT_TAPS; i++) begin
      prod_low[i]  = TERM_W'(signed'(prod_low_r[i]));
      prod_high[i] = TERM_W'(signed'(prod_high_r[i])) <<< SH_LOW_W;
    end
  end

  always_ff @(posedge i_clk) begin
    spsq_low_r  <= scale_r[SCALE_LOW_W-1:0] * psq_r;
    spsq_high_r <= scale_r[SCALE_W-1:SCALE_LOW_W] * psq_r;
    for (int i = 0; i < TGT_TAPS; i++) begin
      single_r[i] <= prod_high[i] + prod_low[i];
    end
  end

  // ===========================================================================
  // Stage 3: S P^2, and P S H[i] times every level
  // ===========================================================================

  logic           [  SPSQ_W-1:0]                 spsq_r;
  orm_bcjr_term_t [TGT_TAPS-1:0]                 triple;
  orm_bcjr_term_t [TGT_TAPS-1:0][PAM_LEVELS-1:0] term_r;

  always_comb begin
    for (int i = 0; i < TGT_TAPS; i++) begin
      triple[i] = single_r[i] + (single_r[i] <<< 1);
    end
  end

  // levels -3, -1, +1, +3
  always_ff @(posedge i_clk) begin
    spsq_r <= (SPSQ_W'(spsq_high_r) << SCALE_LOW_W) + SPSQ_W'(spsq_low_r);
    for (int i = 0; i < TGT_TAPS; i++) begin
      term_r[i][0] <= -triple[i];
      term_r[i][1] <= -single_r[i];
      term_r[i][2] <= single_r[i];
      term_r[i][3] <= triple[i];
    end
  end

  // ===========================================================================
  // Stage 4: a[n] and a[n-1] terms paired, S P^2 joined to the a[n-2] terms
  // ===========================================================================

  // Each sum is formed at the width it needs, to keep its carry chain short.
  orm_bcjr_pair_t [NUM_STATES-1:0]               pair_r;
  logic           [PAM_LEVELS-1:0][BM_SUM_W-1:0] oldest_r;

  always_ff @(posedge i_clk) begin
    for (int x = 0; x < PAM_LEVELS; x++) begin
      for (int y = 0; y < PAM_LEVELS; y++) begin
        pair_r[PAM_LEVELS*x+y] <= PAIR_W'(term_r[0][x]) + PAIR_W'(term_r[1][y]);
      end
    end
    for (int z = 0; z < PAM_LEVELS; z++) begin
      oldest_r[z] <= BM_SUM_W'(spsq_r) + (BM_SUM_W'(term_r[2][z]) <<< 1);
    end
  end

  // ===========================================================================
  // Stage 5: S (P - YH)^2 of every branch, rounded and saturated
  // ===========================================================================

  // Sums wrap at BM_SUM_W bits. The true sum is never negative and stays
  // below 2^43, so the wrapped value is exact. The level terms are odd in
  // the level, so the terms that branch c subtracts are read at the
  // mirrored levels and added.
  logic             [NUM_BRANCHES-1:0][BM_SUM_W-1:0] sum;
  orm_bcjr_bm_vec_t                                  bm_nxt;

  always_comb begin
    for (int c = 0; c < NUM_BRANCHES; c++) begin
      sum[c] = BM_SUM_W'(i_vconst[c])
             + (BM_SUM_W'(pair_r[NUM_STATES-1-c/PAM_LEVELS]) <<< 1)
             + oldest_r[PAM_LEVELS-1-c%PAM_LEVELS];
      if (|sum[c][BM_SUM_W-1:BM_SHIFT+BM_W]) begin
        bm_nxt[c] = BM_W'(BM_MAX);
      end else begin
        bm_nxt[c] = sum[c][BM_SHIFT+:BM_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_bm <= bm_nxt;
  end

endmodule
