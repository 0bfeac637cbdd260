// =============================================================================
// orm_formal_acs.sv : modulo window step of orm_bcjr_acs
// =============================================================================

module orm_formal_acs
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter int TARGET   = -1
) (
    input orm_bcjr_sm_t                           i_base,
    input logic             [NUM_STATES-1:0][8:0] i_group_offset,
    input logic             [NUM_STATES-1:0][8:0] i_member_offset,
    input orm_bcjr_mask_t                         i_valid,
    input orm_bcjr_bm_vec_t                       i_bm,
    input orm_bcjr_levels_t                       i_allowed
);

  // Window limits in units of the largest branch metric
  localparam int OFFSET_MAX = BM_MAX;
  localparam int CANDIDATE_SPREAD = 3 * BM_MAX;
  localparam int REL_W = SM_W;

  // Sibling states share their sources, forward the low digit and backward
  // the high digit.
  function automatic int group_of(int state);
    return BACKWARD ? state / PAM_LEVELS : state % PAM_LEVELS;
  endfunction

  function automatic bit close(logic [SM_W-1:0] first, logic [SM_W-1:0] second);
    return ((first >= second) ? first - second : second - first) <= SM_W'(BM_MAX);
  endfunction

  function automatic bit in_window(orm_bcjr_sm_t difference, int limit);
    return ($signed(difference) <= limit) && ($signed(difference) >= -limit);
  endfunction

  // ===========================================================================
  // Metrics in the window
  // ===========================================================================

  // Every valid metric is base + group offset + member offset, both offsets
  // within one branch metric. The step below maps this form onto itself, and
  // the start of a recursion (all zero) has it.
  orm_bcjr_sm_vec_t metric_in;
  orm_bcjr_sm_vec_t metric;
  orm_bcjr_mask_t   valid;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      metric_in[s] = i_base + SM_W'(i_group_offset[group_of(s)]) + SM_W'(i_member_offset[s]);
    end
  end

  always_comb begin
    assume ((i_allowed == '1) || ((i_allowed != '0) && ((i_allowed & (i_allowed - 1'b1)) == '0)));
    for (int s = 0; s < NUM_STATES; s++) begin
      assume (i_group_offset[s] <= 9'(OFFSET_MAX));
      assume (i_member_offset[s] <= 9'(OFFSET_MAX));
      for (int t = 0; t < NUM_STATES; t++) begin
        if (i_valid[s] && i_valid[t]) begin
          assume (i_valid[PAM_LEVELS*(s/PAM_LEVELS)+t%PAM_LEVELS]);
        end
      end
    end
  end

  orm_bcjr_acs #(
      .BACKWARD(BACKWARD)
  ) u_dut (
      .i_metric (metric_in),
      .i_valid  (i_valid),
      .i_bm     (i_bm),
      .i_allowed(i_allowed),
      .o_metric (metric),
      .o_valid  (valid)
  );

  // ===========================================================================
  // Window of the result
  // ===========================================================================

  // Each result lies within one branch metric above the smallest source of
  // its group, and those smallest sources lie within one branch metric of
  // each other. That gives the next step its base and offsets.
  logic [NUM_STATES-1:0][REL_W-1:0] relative;
  logic [PAM_LEVELS-1:0][REL_W-1:0] source_min;
  logic [PAM_LEVELS-1:0]            source_any;

  always_comb begin
    source_min = '1;
    source_any = '0;
    for (int g = 0; g < PAM_LEVELS; g++) begin
      for (int k = 0; k < PAM_LEVELS; k++) begin
        int               source;
        logic             usable;
        logic [REL_W-1:0] offset;
        source = BACKWARD ? PAM_LEVELS * k + g : PAM_LEVELS * g + k;
        usable = i_valid[source] && (!BACKWARD || i_allowed[k]);
        offset = REL_W'(i_group_offset[group_of(source)]) + REL_W'(i_member_offset[source]);
        if (usable) begin
          source_any[g] = 1'b1;
          if (offset < source_min[g]) begin
            source_min[g] = offset;
          end
        end
      end
    end
    for (int s = 0; s < NUM_STATES; s++) begin
      relative[s] = metric[s] - i_base;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      if ((TARGET < 0 || s == TARGET) && valid[s]) begin
        assert (source_any[group_of(s)]);
        assert (relative[s] >= source_min[group_of(s)]);
        assert (relative[s] - source_min[group_of(s)] <= REL_W'(OFFSET_MAX));
      end
      for (int t = 0; t < NUM_STATES; t++) begin
        if ((TARGET < 0 || s == TARGET) && valid[s] && valid[t]) begin
          assert (valid[PAM_LEVELS*(s/PAM_LEVELS)+t%PAM_LEVELS]);
          assert (close(source_min[group_of(s)], source_min[group_of(t)]));
        end
      end
    end

    // The property itself: valid candidates of a state stay within 2^11.
    for (int o = 0; o < NUM_STATES; o++) begin
      if (TARGET >= 0 && o != TARGET) continue;
      for (int k = 0; k < PAM_LEVELS; k++) begin
        for (int l = 0; l < PAM_LEVELS; l++) begin
          if (u_dut.candidate_valid[o][k] && u_dut.candidate_valid[o][l]) begin
            assert (in_window(u_dut.candidate[o][k] - u_dut.candidate[o][l], CANDIDATE_SPREAD));
          end
        end
      end
    end
  end

endmodule
