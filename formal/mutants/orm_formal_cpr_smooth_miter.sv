// =============================================================================
// orm_formal_cpr_smooth_miter.sv : mutated orm_cpr_smooth against the sources
// =============================================================================

module orm_formal_cpr_smooth_miter
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input orm_cpr_set_t [1:0] i_set,
    input logic               i_valid,
    input orm_phase_t         i_phase,
    input orm_phase_t         i_check,
    input logic               i_present,
    input orm_cpr_bnd_t       i_bnd
);

  logic         gold_valid;
  logic         mutant_valid;
  orm_cpr_rec_t gold_rec;
  orm_cpr_rec_t mutant_rec;

  // The configuration below takes this instance from the sources.
  orm_cpr_smooth u_gold (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_set    (i_set),
      .i_valid  (i_valid),
      .i_phase  (i_phase),
      .i_check  (i_check),
      .i_present(i_present),
      .i_bnd    (i_bnd),
      .o_valid  (gold_valid),
      .o_rec    (gold_rec)
  );

  orm_cpr_smooth u_mutant (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_set    (i_set),
      .i_valid  (i_valid),
      .i_phase  (i_phase),
      .i_check  (i_check),
      .i_present(i_present),
      .i_bnd    (i_bnd),
      .o_valid  (mutant_valid),
      .o_rec    (mutant_rec)
  );

  // ===========================================================================
  // Register groups of both copies
  // ===========================================================================

  logic same_other;
  logic same_result;

  // every register but shift_r and the result stage
  always_comb begin
    same_other = 1'b1;
    same_other &= (u_gold.filled_r == u_mutant.filled_r);
    same_other &= (u_gold.res_valid_r == u_mutant.res_valid_r);
    same_other &= (u_gold.wprod_valid_r == u_mutant.wprod_valid_r);
    same_other &= (u_gold.wprod_has_ref_r == u_mutant.wprod_has_ref_r);
    same_other &= (u_gold.wprod_ref_r == u_mutant.wprod_ref_r);
    same_other &= (u_gold.wprod_bnd_r == u_mutant.wprod_bnd_r);
    same_other &= (u_gold.wprod_check_r == u_mutant.wprod_check_r);
    same_other &= (u_gold.wprod_present_r == u_mutant.wprod_present_r);
    same_other &= (u_gold.wprod_next_present_r == u_mutant.wprod_next_present_r);
    same_other &= (u_gold.wprod_next_phase_r == u_mutant.wprod_next_phase_r);
    same_other &= (u_gold.sum_valid_r == u_mutant.sum_valid_r);
    same_other &= (u_gold.sum_a_r == u_mutant.sum_a_r);
    same_other &= (u_gold.sum_b_r == u_mutant.sum_b_r);
    same_other &= (u_gold.sum_has_ref_r == u_mutant.sum_has_ref_r);
    same_other &= (u_gold.sum_ref_r == u_mutant.sum_ref_r);
    same_other &= (u_gold.sum_bnd_r == u_mutant.sum_bnd_r);
    same_other &= (u_gold.sum_check_r == u_mutant.sum_check_r);
    same_other &= (u_gold.sum_present_r == u_mutant.sum_present_r);
    same_other &= (u_gold.sum_next_present_r == u_mutant.sum_next_present_r);
    same_other &= (u_gold.sum_next_phase_r == u_mutant.sum_next_phase_r);
    same_other &= (u_gold.u_div.valid_r == u_mutant.u_div.valid_r);
    same_other &= (u_gold.u_div.o_quot == u_mutant.u_div.o_quot);
    same_other &= (u_gold.u_div.o_side == u_mutant.u_div.o_side);
    same_other &= (u_gold.last_phase_r == u_mutant.last_phase_r);
    same_other &= (u_gold.o_rec == u_mutant.o_rec);
    same_other &= (u_gold.o_valid == u_mutant.o_valid);
    for (int index = 0; index < WINDOW; index++) begin
      same_other &= (u_gold.window_r[index] == u_mutant.window_r[index]);
      same_other &= (u_gold.wprod_r[index] == u_mutant.wprod_r[index]);
      same_other &= (u_gold.wkept_r[index] == u_mutant.wkept_r[index]);
    end
    for (int stage = 0; stage <= MEAN_W; stage++) begin
      same_other &= (u_gold.u_div.rem_r[stage] == u_mutant.u_div.rem_r[stage]);
      same_other &= (u_gold.u_div.den_r[stage] == u_mutant.u_div.den_r[stage]);
      same_other &= (u_gold.u_div.quot_r[stage] == u_mutant.u_div.quot_r[stage]);
      same_other &= (u_gold.u_div.neg_r[stage] == u_mutant.u_div.neg_r[stage]);
      same_other &= (u_gold.u_div.zero_r[stage] == u_mutant.u_div.zero_r[stage]);
      same_other &= (u_gold.u_div.side_r[stage] == u_mutant.u_div.side_r[stage]);
    end
  end

  // result stage
  always_comb begin
    same_result = 1'b1;
    same_result &= (u_gold.res_usable_r == u_mutant.res_usable_r);
    same_result &= (u_gold.res_thr_r == u_mutant.res_thr_r);
    same_result &= (u_gold.res_has_ref_r == u_mutant.res_has_ref_r);
    same_result &= (u_gold.res_ref_r == u_mutant.res_ref_r);
    same_result &= (u_gold.res_bnd_r == u_mutant.res_bnd_r);
    same_result &= (u_gold.res_check_r == u_mutant.res_check_r);
    same_result &= (u_gold.res_present_r == u_mutant.res_present_r);
    same_result &= (u_gold.res_next_present_r == u_mutant.res_next_present_r);
    same_result &= (u_gold.res_next_phase_r == u_mutant.res_next_phase_r);
    for (int index = 0; index < WINDOW; index++) begin
      same_result &= (u_gold.res_r[index] == u_mutant.res_r[index]);
      same_result &= (u_gold.res_weight_r[index] == u_mutant.res_weight_r[index]);
    end
  end

  // ===========================================================================
  // Power-up state
  // ===========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (same_other && same_result && (u_gold.shift_r == u_mutant.shift_r));
    end
  end

  // ===========================================================================
  // Outputs, then the lemmas of the induction
  // ===========================================================================

  always_comb begin
    assert (gold_valid == mutant_valid);
    assert (gold_rec == mutant_rec);
    assert (same_other);
    assert ((u_gold.shift_r == u_mutant.shift_r) || u_gold.filled_r == '0);
    assert (!u_gold.res_valid_r || same_result);
  end

endmodule

// verilog_format: off
config orm_formal_cpr_smooth_miter_cfg;
  design work.orm_formal_cpr_smooth_miter;
  default liblist work;
  instance orm_formal_cpr_smooth_miter.u_gold liblist gold;
endconfig
// verilog_format: on
