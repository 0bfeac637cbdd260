// =============================================================================
// orm_bcjr_acs.sv : one-clock add-compare-select of 16 states
// =============================================================================

module orm_bcjr_acs
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  orm_bcjr_sm_vec_t i_metric,
    input  orm_bcjr_mask_t   i_valid,
    input  orm_bcjr_bm_vec_t i_bm,
    input  orm_bcjr_levels_t i_allowed,
    output orm_bcjr_sm_vec_t o_metric,
    output orm_bcjr_mask_t   o_valid
);

  // ===========================================================================
  // Candidates
  // ===========================================================================

  // Forward: state 4x+y takes 4y+z over z. Backward: state 4y+z takes 4x+y
  // over x. Candidate k is z forward and x backward.
  orm_bcjr_sm_t [NUM_STATES-1:0][PAM_LEVELS-1:0] candidate;
  logic         [NUM_STATES-1:0][PAM_LEVELS-1:0] candidate_valid;

  always_comb begin
    for (int o = 0; o < NUM_STATES; o++) begin
      for (int k = 0; k < PAM_LEVELS; k++) begin
        logic [ STATE_W-1:0] source;
        logic [BRANCH_W-1:0] branch;
        logic [ LEVEL_W-1:0] level;
        if (BACKWARD) begin
          source = STATE_W'(PAM_LEVELS * k + o / PAM_LEVELS);
          branch = BRANCH_W'(NUM_STATES * k + o);
          level  = LEVEL_W'(k);
        end else begin
          source = STATE_W'(PAM_LEVELS * (o % PAM_LEVELS) + k);
          branch = BRANCH_W'(PAM_LEVELS * o + k);
          level  = LEVEL_W'(o / PAM_LEVELS);
        end
        candidate[o][k]       = i_metric[source] + SM_W'(i_bm[branch]);
        candidate_valid[o][k] = i_valid[source] & i_allowed[level];
      end
    end
  end

  // ===========================================================================
  // Compare and select
  // ===========================================================================

  // Six modulo comparators a state. On a tie the higher index wins, which
  // keeps the order total and does not change the selected value.
  logic [NUM_STATES-1:0][PAM_LEVELS-1:0][PAM_LEVELS-1:0] beats;
  logic [NUM_STATES-1:0][PAM_LEVELS-1:0]                 winner;

  always_comb begin
    beats = '0;
    for (int o = 0; o < NUM_STATES; o++) begin
      for (int i = 0; i < PAM_LEVELS; i++) begin
        for (int j = i + 1; j < PAM_LEVELS; j++) begin
          orm_bcjr_sm_t difference;
          difference = candidate[o][i] - candidate[o][j];
          beats[o][i][j] = difference[SM_W-1];
          beats[o][j][i] = ~difference[SM_W-1];
        end
      end
      for (int i = 0; i < PAM_LEVELS; i++) begin
        winner[o][i] = candidate_valid[o][i];
        for (int j = 0; j < PAM_LEVELS; j++) begin
          if (j != i) begin
            winner[o][i] &= beats[o][i][j] | ~candidate_valid[o][j];
          end
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_STATES; o++) begin
      o_metric[o] = '0;
      for (int k = 0; k < PAM_LEVELS; k++) begin
        o_metric[o] |= candidate[o][k] & {SM_W{winner[o][k]}};
      end
      o_valid[o] = |candidate_valid[o];
    end
  end

endmodule
