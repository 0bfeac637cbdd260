// =============================================================================
// orm_formal_cfo_fine_miter.sv : mutated orm_cfo_fine against the sources
// =============================================================================

module orm_formal_cfo_fine_miter
  import orm_pkg::*;
  import orm_cfo_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_drift_valid,
    input logic signed [DRIFT_W-1:0] i_drift,
    input orm_seg_id_t               i_drift_id,
    input logic                      i_drift_good,
    input logic        [        7:0] i_kp,
    input logic        [        7:0] i_ki,
    input logic                      i_gain_load,
    input logic                      i_seg_first,
    input orm_seg_id_t               i_seg_id,
    input logic                      i_coarse_apply,
    input orm_freq_t                 i_coarse_freq,
    input orm_seg_id_t               i_coarse_id,
    input logic                      i_stream_end
);

  logic      gold_apply;
  logic      mutant_apply;
  orm_freq_t gold_freq;
  orm_freq_t mutant_freq;

  // The configuration below takes this instance from the sources.
  orm_cfo_fine u_gold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_drift_valid (i_drift_valid),
      .i_drift       (i_drift),
      .i_drift_id    (i_drift_id),
      .i_drift_good  (i_drift_good),
      .i_kp          (i_kp),
      .i_ki          (i_ki),
      .i_gain_load   (i_gain_load),
      .i_seg_first   (i_seg_first),
      .i_seg_id      (i_seg_id),
      .i_coarse_apply(i_coarse_apply),
      .i_coarse_freq (i_coarse_freq),
      .i_coarse_id   (i_coarse_id),
      .i_stream_end  (i_stream_end),
      .o_apply       (gold_apply),
      .o_freq        (gold_freq)
  );

  orm_cfo_fine u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_drift_valid (i_drift_valid),
      .i_drift       (i_drift),
      .i_drift_id    (i_drift_id),
      .i_drift_good  (i_drift_good),
      .i_kp          (i_kp),
      .i_ki          (i_ki),
      .i_gain_load   (i_gain_load),
      .i_seg_first   (i_seg_first),
      .i_seg_id      (i_seg_id),
      .i_coarse_apply(i_coarse_apply),
      .i_coarse_freq (i_coarse_freq),
      .i_coarse_id   (i_coarse_id),
      .i_stream_end  (i_stream_end),
      .o_apply       (mutant_apply),
      .o_freq        (mutant_freq)
  );

  // ===========================================================================
  // Register groups of both copies
  // ===========================================================================

  logic       same_other;
  logic       same_integral;
  logic       same_integral_next;
  logic       same_freq_next;
  logic       settle_pair;
  logic [2:0] gold_settle;
  logic [2:0] mutant_settle;

  // every register but settle_r and the integrator chain
  always_comb begin
    same_other = 1'b1;
    same_other &= (u_gold.coarse_seen_r == u_mutant.coarse_seen_r);
    same_other &= (u_gold.coarse_near_r == u_mutant.coarse_near_r);
    same_other &= (u_gold.coarse_id_r == u_mutant.coarse_id_r);
    same_other &= (u_gold.head_r == u_mutant.head_r);
    same_other &= (u_gold.tail_r == u_mutant.tail_r);
    same_other &= (u_gold.count_r == u_mutant.count_r);
    same_other &= (u_gold.head_entry_r == u_mutant.head_entry_r);
    same_other &= (u_gold.head_valid_r == u_mutant.head_valid_r);
    same_other &= (u_gold.kp_r == u_mutant.kp_r);
    same_other &= (u_gold.ki_r == u_mutant.ki_r);
    same_other &= (u_gold.step_r == u_mutant.step_r);
    same_other &= (u_gold.proportional_r == u_mutant.proportional_r);
    for (int index = 0; index < 16; index++) begin
      same_other &= (u_gold.queue_r[index] == u_mutant.queue_r[index]);
    end
  end

  // integrator chain
  assign same_integral      = u_gold.integral_r == u_mutant.integral_r;
  assign same_integral_next = u_gold.integral_next_r == u_mutant.integral_next_r;
  assign same_freq_next     = u_gold.freq_next_r == u_mutant.freq_next_r;

  assign gold_settle        = u_gold.settle_r;
  assign mutant_settle      = u_mutant.settle_r;

  // From a clear the sources count 0, 1, 2 ... 6 and the mutant 0, 7, 6.
  always_comb begin
    settle_pair = 1'b0;
    settle_pair |= gold_settle == mutant_settle && (gold_settle == 3'd0 || gold_settle == 3'd6);
    settle_pair |= gold_settle == 3'd1 && mutant_settle == 3'd7;
    settle_pair |= gold_settle >= 3'd2 && gold_settle <= 3'd5 && mutant_settle == 3'd6;
  end

  // ===========================================================================
  // Power-up state and input rules
  // ===========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Power-up: both copies hold one arbitrary state, and reset is asserted on
  // the first clock. Source: Ormoc-MLSE interface and register map, section
  // Reset (i_rst_n must be held low after power-up, and the outputs are
  // unknown until the reset has reached the units).
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (same_other && same_integral && same_integral_next && same_freq_next);
      assume (gold_settle == mutant_settle);
    end
  end

  // Drift on time: ap_not_late of orm_cfo_fine in the sources, with its
  // disable iff (!i_rst_n). A head must have settled when its segment starts,
  // unless a flush comes on that clock.
  always_comb begin
    if (i_rst_n) begin
      assume (!(u_gold.late && !u_gold.flush));
    end
  end

  // ===========================================================================
  // Outputs, then the lemmas of the induction
  // ===========================================================================

  // o_apply is compared outside reset only, because on a reset clock a head
  // can be due in the mutant and late in the sources, which ap_not_late does
  // not check. o_freq is compared only with o_apply, which qualifies it,
  // because a late head on a stream end loads the integrator of the mutant
  // until the next coarse estimate.
  always_comb begin
    if (i_rst_n) begin
      assert (gold_apply == mutant_apply);
    end
    if (gold_apply || mutant_apply) begin
      assert (gold_freq == mutant_freq);
    end
  end

  // lemmas
  always_comb begin
    assert (same_other);
    assert (first_r || settle_pair);
    assert (first_r || u_gold.count_r == '0 || u_gold.coarse_seen_r);
    assert (!u_gold.coarse_seen_r || same_integral);
    assert (u_gold.count_r == '0 || gold_settle == 3'd0 || same_integral_next);
  end

  // ===========================================================================
  // Settle logic in use
  // ===========================================================================

  always_comb begin
    cover (i_rst_n && u_gold.head_check && gold_settle != mutant_settle);
    cover (i_rst_n && gold_apply && mutant_apply);
  end

endmodule

// verilog_format: off
config orm_formal_cfo_fine_miter_cfg;
  design work.orm_formal_cfo_fine_miter;
  default liblist work;
  instance orm_formal_cfo_fine_miter.u_gold liblist gold;
endconfig
// verilog_format: on
