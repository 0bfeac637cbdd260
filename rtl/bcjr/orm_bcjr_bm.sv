// =============================================================================
// orm_bcjr_bm.sv : branch metrics of one trellis step
// =============================================================================

module orm_bcjr_bm
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                             i_clk,
    input  orm_bcjr_samples_t                i_sample,
    input  orm_bcjr_sh_t      [TGT_TAPS-1:0] i_sh,
    input  logic              [ SCALE_W-1:0] i_scale,
    input  orm_bcjr_vtable_t                 i_vconst,
    output orm_bcjr_bm_vec_t                 o_bm
);

  // ===========================================================================
  // Stage 1: P^2, and P S H[i] as four tiles
  // ===========================================================================

  // Each tile multiplies its own sample copy by a 7-bit slice of S H[i], so
  // that no select line of a product spans more than one slice. The top
  // slice carries the sign.
  localparam int SH_TOP_W = SH_W - (SH_SLICES - 1) * SH_SLICE_W;
  localparam int TILE_W = P_W + SH_SLICE_W + 1;

  logic signed  [     P_W-1:0]                            p_square;
  logic signed  [     P_W-1:0]                            p_tile   [TGT_TAPS][SH_SLICES];
  orm_bcjr_sh_t [TGT_TAPS-1:0]                            sh_r;
  logic         [ SCALE_W-1:0]                            scale_r;
  logic         [   PSQ_W-1:0]                            psq_r;
  logic signed  [TGT_TAPS-1:0][SH_SLICES-1:0][TILE_W-1:0] tile_r;

  assign p_square = {i_sample[0], 1'b0};

  always_comb begin
    for (int i = 0; i < TGT_TAPS; i++) begin
      for (int k = 0; k < SH_SLICES; k++) begin
        p_tile[i][k] = {i_sample[1+i*SH_SLICES+k], 1'b0};
      end
    end
  end

  // Local copies of the segment constants keep their fan-out inside the
  // recursion. They change only between runs.
  always_ff @(posedge i_clk) begin
    sh_r    <= i_sh;
    scale_r <= i_scale;
  end

  always_ff @(posedge i_clk) begin
    psq_r <= PSQ_W'(p_square * p_square);
    for (int i = 0; i < TGT_TAPS; i++) begin
      for (int k = 0; k < SH_SLICES - 1; k++) begin
        tile_r[i][k] <= TILE_W'(p_tile[i][k] * signed'({1'b0, sh_r[i][k*SH_SLICE_W+:SH_SLICE_W]}));
      end
      tile_r[i][SH_SLICES-1] <= TILE_W'(p_tile[i][SH_SLICES-1]
                                        * signed'(sh_r[i][SH_W-1-:SH_TOP_W]));
    end
  end

  // ===========================================================================
  // Stage 2: tiles of S P^2, tiles of P S H[i] joined
  // ===========================================================================

  // S P^2 is formed as tiles of a 4-bit slice of S and a half of P^2, so
  // no select line of a multiplier spans the whole of P^2.
  localparam int SLICES = 4;
  localparam int SLICE_W = SCALE_W / SLICES;
  localparam int PSQ_LOW_W = (PSQ_W + 1) / 2;
  localparam int PSQ_HIGH_W = PSQ_W - PSQ_LOW_W;

  logic           [  SLICES-1:0][ SLICE_W+PSQ_LOW_W-1:0] spsq_low_r;
  logic           [  SLICES-1:0][SLICE_W+PSQ_HIGH_W-1:0] spsq_high_r;
  orm_bcjr_term_t [TGT_TAPS-1:0]                         product;
  orm_bcjr_term_t [TGT_TAPS-1:0]                         single_r;
  orm_bcjr_term_t [TGT_TAPS-1:0]                         negative_r;

  always_comb begin
    for (int i = 0; i < TGT_TAPS; i++) begin
      product[i] = '0;
      for (int k = 0; k < SH_SLICES; k++) begin
        product[i] = product[i] + (TERM_W'(signed'(tile_r[i][k])) <<< (k * SH_SLICE_W));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SLICES; j++) begin
      spsq_low_r[j]  <= scale_r[j*SLICE_W+:SLICE_W] * psq_r[PSQ_LOW_W-1:0];
      spsq_high_r[j] <= scale_r[j*SLICE_W+:SLICE_W] * psq_r[PSQ_W-1:PSQ_LOW_W];
    end
    for (int i = 0; i < TGT_TAPS; i++) begin
      single_r[i]   <= product[i];
      negative_r[i] <= -product[i];
    end
  end

  // ===========================================================================
  // Stage 3: S P^2, and the lower parts of P S H[i] times every level
  // ===========================================================================

  // Every sum from stage 4 on is split at BM_SHIFT of the branch sum. The
  // lower parts run a clock ahead of the upper parts and hand them their
  // carries, so that no carry chain spans the whole word. Pairs are doubled
  // in the branch sum, so their split lies one bit lower. The level terms
  // are split the same way a stage earlier, so the multiples of three form
  // their upper parts in stage 4.
  localparam int UPPER_W = BM_SUM_W - BM_SHIFT;
  localparam int TERM_LOWER_W = BM_SHIFT - 1;
  localparam int TERM_UPPER_W = TERM_W - TERM_LOWER_W;
  localparam int SPSQ_UPPER_W = SPSQ_W - BM_SHIFT;
  localparam int CARRY_W = 2;

  // The negative terms come from their own stage-2 sum, so that no level
  // term needs a negation behind its multiple of three.
  logic [  SPSQ_W-1:0]                                     spsq_r;
  logic [TGT_TAPS-1:0][TERM_LOWER_W+1:0]                   triple_lower;
  logic [TGT_TAPS-1:0][TERM_LOWER_W+1:0]                   negative_triple_lower;
  logic [TGT_TAPS-1:0][  PAM_LEVELS-1:0][TERM_LOWER_W-1:0] term_lower_r;
  logic [TGT_TAPS-1:0][     CARRY_W-1:0]                   triple_carry_r;
  logic [TGT_TAPS-1:0][     CARRY_W-1:0]                   negative_triple_carry_r;
  logic [TGT_TAPS-1:0][TERM_UPPER_W-1:0]                   single_upper_r;
  logic [TGT_TAPS-1:0][TERM_UPPER_W-1:0]                   negative_upper_r;

  always_comb begin
    for (int i = 0; i < TGT_TAPS; i++) begin
      triple_lower[i] = (TERM_LOWER_W + 2)'(single_r[i][TERM_LOWER_W-1:0])
                      + (TERM_LOWER_W + 2)'({single_r[i][TERM_LOWER_W-1:0], 1'b0});
      negative_triple_lower[i] = (TERM_LOWER_W + 2)'(negative_r[i][TERM_LOWER_W-1:0])
                               + (TERM_LOWER_W + 2)'({negative_r[i][TERM_LOWER_W-1:0], 1'b0});
    end
  end

  logic [SPSQ_W-1:0] spsq_nxt;

  always_comb begin
    spsq_nxt = '0;
    for (int j = 0; j < SLICES; j++) begin
      spsq_nxt = spsq_nxt + (SPSQ_W'(spsq_low_r[j]) << (j * SLICE_W))
               + (SPSQ_W'(spsq_high_r[j]) << (j * SLICE_W + PSQ_LOW_W));
    end
  end

  // levels -3, -1, +1, +3
  always_ff @(posedge i_clk) begin
    spsq_r <= spsq_nxt;
    for (int i = 0; i < TGT_TAPS; i++) begin
      term_lower_r[i][0]         <= negative_triple_lower[i][TERM_LOWER_W-1:0];
      term_lower_r[i][1]         <= negative_r[i][TERM_LOWER_W-1:0];
      term_lower_r[i][2]         <= single_r[i][TERM_LOWER_W-1:0];
      term_lower_r[i][3]         <= triple_lower[i][TERM_LOWER_W-1:0];
      negative_triple_carry_r[i] <= negative_triple_lower[i][TERM_LOWER_W+:CARRY_W];
      triple_carry_r[i]          <= triple_lower[i][TERM_LOWER_W+:CARRY_W];
      negative_upper_r[i]        <= negative_r[i][TERM_W-1:TERM_LOWER_W];
      single_upper_r[i]          <= single_r[i][TERM_W-1:TERM_LOWER_W];
    end
  end

  // ===========================================================================
  // Stage 4: lower parts of the pairs and of S P^2 + 2 a[n-2] P S H[2]
  // ===========================================================================

  logic [  NUM_STATES-1:0][TERM_LOWER_W:0]                   pair_lower_r;
  logic [  PAM_LEVELS-1:0][    BM_SHIFT:0]                   oldest_lower_r;
  logic [    TGT_TAPS-1:0][PAM_LEVELS-1:0][TERM_UPPER_W-1:0] term_upper_r;
  logic [SPSQ_UPPER_W-1:0]                                   spsq_upper_r;

  always_ff @(posedge i_clk) begin
    for (int x = 0; x < PAM_LEVELS; x++) begin
      for (int y = 0; y < PAM_LEVELS; y++) begin
        pair_lower_r[PAM_LEVELS*x+y] <= (TERM_LOWER_W + 1)'(term_lower_r[0][x])
                                      + (TERM_LOWER_W + 1)'(term_lower_r[1][y]);
      end
    end
    for (int z = 0; z < PAM_LEVELS; z++) begin
      oldest_lower_r[z] <= (BM_SHIFT + 1)'(spsq_r[BM_SHIFT-1:0])
                         + (BM_SHIFT + 1)'({term_lower_r[2][z], 1'b0});
    end
    for (int i = 0; i < TGT_TAPS; i++) begin
      term_upper_r[i][0] <= negative_upper_r[i] + (negative_upper_r[i] << 1)
                          + TERM_UPPER_W'(negative_triple_carry_r[i]);
      term_upper_r[i][1] <= negative_upper_r[i];
      term_upper_r[i][2] <= single_upper_r[i];
      term_upper_r[i][3] <= single_upper_r[i] + (single_upper_r[i] << 1)
                          + TERM_UPPER_W'(triple_carry_r[i]);
    end
    spsq_upper_r <= spsq_r[SPSQ_W-1:BM_SHIFT];
  end

  // ===========================================================================
  // Stage 5: upper parts of the pairs and a[n-2] sums, lower branch carries
  // ===========================================================================

  // Sums wrap at BM_SUM_W bits. The true sum is never negative and stays
  // below 2^43, so the wrapped value is exact. The level terms are odd in
  // the level, so the terms that branch c subtracts are read at the
  // mirrored levels and added. The constants change only between runs, so
  // stages 5 and 6 both read them straight from the setup.
  logic [NUM_BRANCHES-1:0][        BM_SUM_W-1:0] vconst_sum;
  logic [NUM_BRANCHES-1:0][BM_SHIFT+CARRY_W-1:0] lower_sum;
  logic [NUM_BRANCHES-1:0][         CARRY_W-1:0] carry_r;
  logic [  NUM_STATES-1:0][         UPPER_W-1:0] pair_upper_r;
  logic [  PAM_LEVELS-1:0][         UPPER_W-1:0] oldest_upper_r;

  always_comb begin
    for (int c = 0; c < NUM_BRANCHES; c++) begin
      vconst_sum[c] = BM_SUM_W'(i_vconst[c]);
      lower_sum[c] = (BM_SHIFT + CARRY_W)'(vconst_sum[c][BM_SHIFT-1:0])
                   + (BM_SHIFT + CARRY_W)'({pair_lower_r[NUM_STATES-1-c/PAM_LEVELS][TERM_LOWER_W-1:0], 1'b0})
                   + (BM_SHIFT + CARRY_W)'(oldest_lower_r[PAM_LEVELS-1-c%PAM_LEVELS][BM_SHIFT-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_BRANCHES; c++) begin
      carry_r[c] <= lower_sum[c][BM_SHIFT+:CARRY_W];
    end
    for (int x = 0; x < PAM_LEVELS; x++) begin
      for (int y = 0; y < PAM_LEVELS; y++) begin
        pair_upper_r[PAM_LEVELS*x+y] <= UPPER_W'(signed'(term_upper_r[0][x]))
                                      + UPPER_W'(signed'(term_upper_r[1][y]))
                                      + UPPER_W'(pair_lower_r[PAM_LEVELS*x+y][TERM_LOWER_W]);
      end
    end
    for (int z = 0; z < PAM_LEVELS; z++) begin
      oldest_upper_r[z] <= UPPER_W'(spsq_upper_r)
                         + UPPER_W'(signed'(term_upper_r[2][z]))
                         + UPPER_W'(oldest_lower_r[z][BM_SHIFT]);
    end
  end

  // ===========================================================================
  // Stage 6: S (P - YH)^2 of every branch, rounded and saturated
  // ===========================================================================

  logic             [NUM_BRANCHES-1:0][UPPER_W-1:0] upper_sum;
  orm_bcjr_bm_vec_t                                 bm_nxt;

  always_comb begin
    for (int c = 0; c < NUM_BRANCHES; c++) begin
      upper_sum[c] = vconst_sum[c][BM_SHIFT+:UPPER_W]
                   + pair_upper_r[NUM_STATES-1-c/PAM_LEVELS]
                   + oldest_upper_r[PAM_LEVELS-1-c%PAM_LEVELS]
                   + UPPER_W'(carry_r[c]);
      if (|upper_sum[c][UPPER_W-1:BM_W]) begin
        bm_nxt[c] = BM_W'(BM_MAX);
      end else begin
        bm_nxt[c] = upper_sum[c][BM_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_bm <= bm_nxt;
  end

endmodule
