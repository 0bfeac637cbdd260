// =============================================================================
// orm_bcjr_combine.sv : symbol metrics of one step from both recursions
// =============================================================================

module orm_bcjr_combine
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic             [STEP_W-1:0] i_step,
    input  orm_bcjr_sm_vec_t              i_alpha,         // A[n]
    input  orm_bcjr_mask_t                i_alpha_valid,
    input  orm_bcjr_mask_t                i_alpha_lowest,  // lowest valid state
    input  orm_bcjr_sm_vec_t              i_beta,          // B[n+1]
    input  orm_bcjr_mask_t                i_beta_valid,
    input  orm_bcjr_mask_t                i_beta_lowest,
    input  orm_bcjr_bm_vec_t              i_bm,
    input  orm_bcjr_levels_t              i_allowed,
    output logic                          o_valid,
    output logic             [STEP_W-1:0] o_step,
    output orm_symm_t                     o_symm
);

  // ===========================================================================
  // Stage 1: re-reference and add
  // ===========================================================================

  orm_bcjr_sm_t                       alpha_base;
  orm_bcjr_sm_t                       beta_base;
  orm_bcjr_total_t [NUM_BRANCHES-1:0] total_nxt;
  orm_bcjr_total_t [NUM_BRANCHES-1:0] total_r;

  always_comb begin
    alpha_base = '0;
    beta_base  = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      alpha_base |= i_alpha[s] & {SM_W{i_alpha_lowest[s]}};
      beta_base |= i_beta[s] & {SM_W{i_beta_lowest[s]}};
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_BRANCHES; c++) begin
      int           source;
      int           target;
      orm_bcjr_sm_t alpha_relative;
      orm_bcjr_sm_t beta_relative;
      source         = c % NUM_STATES;
      target         = c / PAM_LEVELS;
      alpha_relative = i_alpha[source] - alpha_base;
      beta_relative  = i_beta[target] - beta_base;
      if (i_alpha_valid[source] && i_beta_valid[target] && i_allowed[c/NUM_STATES]) begin
        total_nxt[c] = TOTAL_W'(signed'(alpha_relative)) + TOTAL_W'(signed'(beta_relative))
                     + TOTAL_W'({1'b0, i_bm[c]});
      end else begin
        total_nxt[c] = TOTAL_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    total_r <= total_nxt;
  end

  // ===========================================================================
  // Stages 2 and 3: smallest total of each level
  // ===========================================================================

  // A level holds the 16 branches 16x to 16x+15, reduced to four and then
  // to one, two comparator levels a clock.
  orm_bcjr_total_t [PAM_LEVELS-1:0][PAM_LEVELS-1:0] quarter_nxt;
  orm_bcjr_total_t [PAM_LEVELS-1:0][PAM_LEVELS-1:0] quarter_r;
  orm_bcjr_total_t [PAM_LEVELS-1:0]                 level_nxt;
  orm_bcjr_total_t [PAM_LEVELS-1:0]                 level_r;

  function automatic orm_bcjr_total_t smallest_of_four(
      input orm_bcjr_total_t [PAM_LEVELS-1:0] value);
    orm_bcjr_total_t low;
    orm_bcjr_total_t high;
    low  = (value[1] < value[0]) ? value[1] : value[0];
    high = (value[3] < value[2]) ? value[3] : value[2];
    return (high < low) ? high : low;
  endfunction

  always_comb begin
    for (int x = 0; x < PAM_LEVELS; x++) begin
      for (int q = 0; q < PAM_LEVELS; q++) begin
        quarter_nxt[x][q] = smallest_of_four(total_r[NUM_STATES*x+PAM_LEVELS*q+:PAM_LEVELS]);
      end
      level_nxt[x] = smallest_of_four(quarter_r[x]);
    end
  end

  always_ff @(posedge i_clk) begin
    quarter_r <= quarter_nxt;
    level_r   <= level_nxt;
  end

  // ===========================================================================
  // Stage 4: distance to the smallest level, saturated
  // ===========================================================================

  // All twelve ordered differences are formed at once, so the smallest
  // level only selects among them.
  logic signed [PAM_LEVELS-1:0][PAM_LEVELS-1:0][DIFF_W-1:0] difference;
  logic        [PAM_LEVELS-1:0]                             is_smallest;

  always_comb begin
    for (int l = 0; l < PAM_LEVELS; l++) begin
      for (int k = 0; k < PAM_LEVELS; k++) begin
        difference[l][k] = DIFF_W'(level_r[l]) - DIFF_W'(level_r[k]);
      end
    end
    for (int k = 0; k < PAM_LEVELS; k++) begin
      is_smallest[k] = 1'b1;
      for (int j = 0; j < PAM_LEVELS; j++) begin
        if (j < k) begin
          is_smallest[k] &= difference[k][j][DIFF_W-1];
        end else if (j > k) begin
          is_smallest[k] &= ~difference[j][k][DIFF_W-1];
        end
      end
    end
    for (int l = 0; l < PAM_LEVELS; l++) begin
      logic [DIFF_W-1:0] distance;
      distance = '0;
      for (int k = 0; k < PAM_LEVELS; k++) begin
        distance |= difference[l][k] & {DIFF_W{is_smallest[k]}};
      end
      o_symm[l] = (distance > DIFF_W'(SYMM_MAX)) ? SYMM_W'(SYMM_MAX) : distance[SYMM_W-1:0];
    end
  end

  // ===========================================================================
  // Step and valid
  // ===========================================================================

  logic [COMBINE_LAT-2:0]             valid_r;
  logic [COMBINE_LAT-2:0][STEP_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[COMBINE_LAT-3:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    step_r <= {step_r[COMBINE_LAT-3:0], i_step};
  end

  assign o_valid = valid_r[COMBINE_LAT-2];
  assign o_step  = step_r[COMBINE_LAT-2];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  orm_bcjr_mask_t alpha_search;
  orm_bcjr_mask_t beta_search;

  assign alpha_search = orm_bcjr_mask_t'(1) << orm_bcjr_lowest(i_alpha_valid);
  assign beta_search  = orm_bcjr_mask_t'(1) << orm_bcjr_lowest(i_beta_valid);

  ap_lowest_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_alpha_lowest == alpha_search && i_beta_lowest == beta_search)
  else $error("orm_bcjr_combine: stored lowest state differs from the valid flags");
`endif

endmodule
