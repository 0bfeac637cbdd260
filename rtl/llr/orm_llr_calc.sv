// =============================================================================
// orm_llr_calc.sv : Gray bit LLRs from symbol metrics
// =============================================================================

module orm_llr_calc
  import orm_pkg::*;
  import orm_llr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  orm_llr_side_t                    i_side,
    input  orm_symm_vec_t  [    NUM_DIM-1:0] i_symm,
    input  orm_llr_scale_t                   i_scale,
    output logic                             o_valid,
    output orm_llr_side_t                    o_side,
    output logic                             o_next_first,
    output logic           [AXIS_DATA_W-1:0] o_data
);

  // ===========================================================================
  // Valid and side pipeline
  // ===========================================================================

  localparam int STAGES = 3;

  logic          [STAGES-1:0] valid_r;
  orm_llr_side_t [STAGES-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      side_r[0] <= i_side;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_side = side_r[STAGES-1];

  // First beat of an emitted segment on the next clock
  assign o_next_first = valid_r[STAGES-2] && !side_r[STAGES-2].pre && side_r[STAGES-2].first
                        && side_r[STAGES-2].emit;

  // ===========================================================================
  // Metric differences
  // ===========================================================================

  orm_llr_diff_t  [SYM_PER_CLK-1:0][NUM_DIM-1:0][BITS_PER_DIM-1:0] diff_nxt;
  orm_llr_diff_t  [SYM_PER_CLK-1:0][NUM_DIM-1:0][BITS_PER_DIM-1:0] diff_r;
  orm_llr_scale_t                                                  scale_r;

  // b0 is set for +1 and +3, b1 for -1 and +1
  always_comb begin
    for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        logic [SYMM_W-1:0] m3;
        logic [SYMM_W-1:0] m1;
        logic [SYMM_W-1:0] p1;
        logic [SYMM_W-1:0] p3;
        m3 = i_symm[dim][sym][LEVEL_M3];
        m1 = i_symm[dim][sym][LEVEL_M1];
        p1 = i_symm[dim][sym][LEVEL_P1];
        p3 = i_symm[dim][sym][LEVEL_P3];
        diff_nxt[sym][dim][0] = DIFF_W'(signed'({1'b0, min2(p1, p3)})) -
            DIFF_W'(signed'({1'b0, min2(m3, m1)}));
        diff_nxt[sym][dim][1] = DIFF_W'(signed'({1'b0, min2(m1, p1)})) -
            DIFF_W'(signed'({1'b0, min2(m3, p3)}));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      diff_r  <= diff_nxt;
      scale_r <= i_scale;
    end
  end

  // ===========================================================================
  // Scaling
  // ===========================================================================

  orm_llr_prod_t [SYM_PER_CLK-1:0][NUM_DIM-1:0][BITS_PER_DIM-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
        for (int dim = 0; dim < NUM_DIM; dim++) begin
          for (int bit_index = 0; bit_index < BITS_PER_DIM; bit_index++) begin
            prod_r[sym][dim][bit_index] <= PROD_W'(diff_r[sym][dim][bit_index]) *
                PROD_W'(signed'({1'b0, scale_r}));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Round, clip and pack
  // ===========================================================================

  logic [AXIS_DATA_W-1:0] data_nxt;
  logic [AXIS_DATA_W-1:0] data_r;

  always_comb begin
    for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int bit_index = 0; bit_index < BITS_PER_DIM; bit_index++) begin
          orm_arith_t rounded;
          rounded = orm_round(orm_arith_t'(prod_r[sym][dim][bit_index]), LLR_SCALE_FRAC);
          if (rounded > orm_arith_t'(LLR_MAX)) begin
            rounded = orm_arith_t'(LLR_MAX);
          end else if (rounded < -orm_arith_t'(LLR_MAX)) begin
            rounded = -orm_arith_t'(LLR_MAX);
          end
          data_nxt[LLR_W*(LLR_PER_SYM*sym+BITS_PER_DIM*dim+bit_index)+:LLR_W] = LLR_W'(rounded);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      data_r <= data_nxt;
    end
  end

  assign o_data = data_r;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [SYMM_W-1:0] min2(input logic [SYMM_W-1:0] a,
                                             input logic [SYMM_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

endmodule
