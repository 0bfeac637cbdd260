// =============================================================================
// orm_formal_cfo_miter.sv : mutated orm_cfo against the sources
// =============================================================================

module orm_formal_cfo_miter
  import orm_pkg::*;
  import orm_cfo_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input orm_cfg_t                      i_cfg,
    input logic                          i_valid,
    input orm_tag_t                      i_tag,
    input orm_rx_vec_t                   i_x,
    input orm_rx_vec_t                   i_y,
    input orm_sync_state_e               i_sync_state,
    input logic                          i_coarse_req,
    input logic                          i_drift_valid,
    input logic signed     [DRIFT_W-1:0] i_drift,
    input orm_seg_id_t                   i_drift_id,
    input logic                          i_drift_good
);

  localparam int STAGES = 6;
  localparam int HIST_SYM = LAG_LONG;
  localparam int CORDIC_STEPS = ANGLE_STEPS;

  logic                        gold_valid;
  logic                        mutant_valid;
  orm_tag_t                    gold_tag;
  orm_tag_t                    mutant_tag;
  orm_drot_vec_t               gold_x;
  orm_drot_vec_t               mutant_x;
  orm_drot_vec_t               gold_y;
  orm_drot_vec_t               mutant_y;
  logic                        gold_stream_end;
  logic                        mutant_stream_end;
  logic                        gold_coarse_valid;
  logic                        mutant_coarse_valid;
  orm_freq_t                   gold_coarse_df;
  orm_freq_t                   mutant_coarse_df;
  logic          [EPOCH_W-1:0] gold_coarse_epoch;
  logic          [EPOCH_W-1:0] mutant_coarse_epoch;
  orm_freq_t                   gold_freq;
  orm_freq_t                   mutant_freq;
  logic                        gold_ev_coarse;
  logic                        mutant_ev_coarse;

  // The configuration below takes this instance and its children from the
  // sources.
  orm_cfo u_gold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_valid       (i_valid),
      .i_tag         (i_tag),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_sync_state  (i_sync_state),
      .i_coarse_req  (i_coarse_req),
      .i_drift_valid (i_drift_valid),
      .i_drift       (i_drift),
      .i_drift_id    (i_drift_id),
      .i_drift_good  (i_drift_good),
      .o_valid       (gold_valid),
      .o_tag         (gold_tag),
      .o_x           (gold_x),
      .o_y           (gold_y),
      .o_stream_end  (gold_stream_end),
      .o_coarse_valid(gold_coarse_valid),
      .o_coarse_df   (gold_coarse_df),
      .o_coarse_epoch(gold_coarse_epoch),
      .o_freq        (gold_freq),
      .o_ev_coarse   (gold_ev_coarse)
  );

  orm_cfo u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_valid       (i_valid),
      .i_tag         (i_tag),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_sync_state  (i_sync_state),
      .i_coarse_req  (i_coarse_req),
      .i_drift_valid (i_drift_valid),
      .i_drift       (i_drift),
      .i_drift_id    (i_drift_id),
      .i_drift_good  (i_drift_good),
      .o_valid       (mutant_valid),
      .o_tag         (mutant_tag),
      .o_x           (mutant_x),
      .o_y           (mutant_y),
      .o_stream_end  (mutant_stream_end),
      .o_coarse_valid(mutant_coarse_valid),
      .o_coarse_df   (mutant_coarse_df),
      .o_coarse_epoch(mutant_coarse_epoch),
      .o_freq        (mutant_freq),
      .o_ev_coarse   (mutant_ev_coarse)
  );

  // ===========================================================================
  // Control and coarse estimate of both copies
  // ===========================================================================

  logic same_control;
  logic same_coarse;
  logic same_cordic;

  always_comb begin
    same_control = 1'b1;
    same_control &= (u_gold.in_valid_r == u_mutant.in_valid_r);
    same_control &= (u_gold.in_tag_r == u_mutant.in_tag_r);
    same_control &= (u_gold.in_x_r == u_mutant.in_x_r);
    same_control &= (u_gold.in_y_r == u_mutant.in_y_r);
    same_control &= (u_gold.in_hunt_r == u_mutant.in_hunt_r);
    same_control &= (u_gold.last_was_last_r == u_mutant.last_was_last_r);
    same_control &= (u_gold.ended_r == u_mutant.ended_r);
    same_control &= (u_gold.coarse_pending_r == u_mutant.coarse_pending_r);
    same_control &= (u_gold.estimate_wait_r == u_mutant.estimate_wait_r);
    same_control &= (u_gold.estimate_epoch_r == u_mutant.estimate_epoch_r);
    same_control &= (u_gold.freq_pre_r == u_mutant.freq_pre_r);
    same_control &= (u_gold.apply_pending_r == u_mutant.apply_pending_r);
    same_control &= (u_gold.apply_id_r == u_mutant.apply_id_r);
    same_control &= (u_gold.freq_new_r == u_mutant.freq_new_r);
    same_control &= (u_gold.freq_r == u_mutant.freq_r);
    same_control &= (u_gold.coarse_valid_r == u_mutant.coarse_valid_r);
    same_control &= (u_gold.coarse_df_r == u_mutant.coarse_df_r);
    same_control &= (u_gold.ev_coarse_r == u_mutant.ev_coarse_r);
    same_control &= (u_gold.theta_r == u_mutant.theta_r);
    same_control &= (u_gold.theta_1_r == u_mutant.theta_1_r);
    same_control &= (u_gold.theta_2_r == u_mutant.theta_2_r);
    for (int stage = 0; stage < STAGES - 2; stage++) begin
      same_control &= (u_gold.x_d_r[stage] == u_mutant.x_d_r[stage]);
      same_control &= (u_gold.y_d_r[stage] == u_mutant.y_d_r[stage]);
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      same_control &= (u_gold.valid_d_r[stage] == u_mutant.valid_d_r[stage]);
      same_control &= (u_gold.end_d_r[stage] == u_mutant.end_d_r[stage]);
      same_control &= (u_gold.tag_d_r[stage] == u_mutant.tag_d_r[stage]);
    end
  end

  always_comb begin
    same_coarse = 1'b1;
    for (int sym = 0; sym < HIST_SYM; sym++) begin
      same_coarse &= (u_gold.u_coarse.hist_x_r[sym] == u_mutant.u_coarse.hist_x_r[sym]);
      same_coarse &= (u_gold.u_coarse.hist_y_r[sym] == u_mutant.u_coarse.hist_y_r[sym]);
    end
    for (int lag = 0; lag < 2; lag++) begin
      for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
        same_coarse &= (u_gold.u_coarse.z_r[lag][sym] == u_mutant.u_coarse.z_r[lag][sym]);
        same_coarse &= (u_gold.u_coarse.weight_r[lag][sym] == u_mutant.u_coarse.weight_r[lag][sym]);
        same_coarse &= (u_gold.u_coarse.term_r[lag][sym] == u_mutant.u_coarse.term_r[lag][sym]);
      end
      same_coarse &= (u_gold.u_coarse.beat_sum_r[lag] == u_mutant.u_coarse.beat_sum_r[lag]);
      same_coarse &= (u_gold.u_coarse.corr_r[lag] == u_mutant.u_coarse.corr_r[lag]);
      same_coarse &= (u_gold.u_coarse.angle_re_r[lag] == u_mutant.u_coarse.angle_re_r[lag]);
      same_coarse &= (u_gold.u_coarse.angle_im_r[lag] == u_mutant.u_coarse.angle_im_r[lag]);
    end
    for (int stage = 0; stage < 3; stage++) begin
      same_coarse &= (u_gold.u_coarse.flags_r[stage] == u_mutant.u_coarse.flags_r[stage]);
    end
    same_coarse &= (u_gold.u_coarse.corr_done_r == u_mutant.u_coarse.corr_done_r);
    same_coarse &= (u_gold.u_coarse.angle_valid_r == u_mutant.u_coarse.angle_valid_r);
    same_coarse &= (u_gold.u_coarse.freq_r == u_mutant.u_coarse.freq_r);
    same_coarse &= (u_gold.u_coarse.freq_valid_r == u_mutant.u_coarse.freq_valid_r);
  end

  logic [1:0] same_angle;

  for (genvar lag = 0; lag < 2; lag++) begin : g_lag
    always_comb begin
      same_angle[lag] = 1'b1;
      for (int step = 0; step <= CORDIC_STEPS; step++) begin
        same_angle[lag] &= (u_gold.u_coarse.g_angle[lag].u_cordic.x_r[step] ==
                            u_mutant.u_coarse.g_angle[lag].u_cordic.x_r[step]);
        same_angle[lag] &= (u_gold.u_coarse.g_angle[lag].u_cordic.y_r[step] ==
                            u_mutant.u_coarse.g_angle[lag].u_cordic.y_r[step]);
        same_angle[lag] &= (u_gold.u_coarse.g_angle[lag].u_cordic.z_r[step] ==
                            u_mutant.u_coarse.g_angle[lag].u_cordic.z_r[step]);
      end
      same_angle[lag] &= (u_gold.u_coarse.g_angle[lag].u_cordic.valid_r ==
                          u_mutant.u_coarse.g_angle[lag].u_cordic.valid_r);
      same_angle[lag] &= (u_gold.u_coarse.g_angle[lag].u_cordic.o_valid ==
                          u_mutant.u_coarse.g_angle[lag].u_cordic.o_valid);
      same_angle[lag] &= (u_gold.u_coarse.g_angle[lag].u_cordic.o_phase ==
                          u_mutant.u_coarse.g_angle[lag].u_cordic.o_phase);
    end
  end

  assign same_cordic = &same_angle;

  // ===========================================================================
  // Fine loop of both copies
  // ===========================================================================

  logic       same_fine;
  logic       same_integral;
  logic       same_integral_next;
  logic       same_freq_next;
  logic       settle_pair;
  logic [2:0] gold_settle;
  logic [2:0] mutant_settle;

  // every register but settle_r and the integrator chain
  always_comb begin
    same_fine = 1'b1;
    same_fine &= (u_gold.u_fine.coarse_seen_r == u_mutant.u_fine.coarse_seen_r);
    same_fine &= (u_gold.u_fine.coarse_near_r == u_mutant.u_fine.coarse_near_r);
    same_fine &= (u_gold.u_fine.coarse_id_r == u_mutant.u_fine.coarse_id_r);
    same_fine &= (u_gold.u_fine.head_r == u_mutant.u_fine.head_r);
    same_fine &= (u_gold.u_fine.tail_r == u_mutant.u_fine.tail_r);
    same_fine &= (u_gold.u_fine.count_r == u_mutant.u_fine.count_r);
    same_fine &= (u_gold.u_fine.head_entry_r == u_mutant.u_fine.head_entry_r);
    same_fine &= (u_gold.u_fine.head_valid_r == u_mutant.u_fine.head_valid_r);
    same_fine &= (u_gold.u_fine.kp_r == u_mutant.u_fine.kp_r);
    same_fine &= (u_gold.u_fine.ki_r == u_mutant.u_fine.ki_r);
    same_fine &= (u_gold.u_fine.step_r == u_mutant.u_fine.step_r);
    same_fine &= (u_gold.u_fine.proportional_r == u_mutant.u_fine.proportional_r);
    for (int index = 0; index < 16; index++) begin
      same_fine &= (u_gold.u_fine.queue_r[index] == u_mutant.u_fine.queue_r[index]);
    end
  end

  assign same_integral      = u_gold.u_fine.integral_r == u_mutant.u_fine.integral_r;
  assign same_integral_next = u_gold.u_fine.integral_next_r == u_mutant.u_fine.integral_next_r;
  assign same_freq_next     = u_gold.u_fine.freq_next_r == u_mutant.u_fine.freq_next_r;

  assign gold_settle        = u_gold.u_fine.settle_r;
  assign mutant_settle      = u_mutant.u_fine.settle_r;

  // From a clear the sources count 0, 1, 2 ... 6 and the mutant 0, 7, 6.
  always_comb begin
    settle_pair = 1'b0;
    settle_pair |= gold_settle == mutant_settle && (gold_settle == 3'd0 || gold_settle == 3'd6);
    settle_pair |= gold_settle == 3'd1 && mutant_settle == 3'd7;
    settle_pair |= gold_settle >= 3'd2 && gold_settle <= 3'd5 && mutant_settle == 3'd6;
  end

  // ===========================================================================
  // NCO and derotation stages of both copies
  // ===========================================================================

  logic [SMP_PER_CLK-1:0] same_step;
  logic [SMP_PER_CLK-1:0] same_index;
  logic [SMP_PER_CLK-1:0] same_trig;
  logic [SMP_PER_CLK-1:0] same_product;
  logic [SMP_PER_CLK-1:0] same_sample;
  logic                   same_freq_1;

  assign same_freq_1 = u_gold.freq_1_r == u_mutant.freq_1_r;

  for (genvar smp = 0; smp < SMP_PER_CLK; smp++) begin : g_smp
    assign same_step[smp] = u_gold.step_2_r[smp] == u_mutant.step_2_r[smp];
    assign same_index[smp] = u_gold.idx_3_r[smp] == u_mutant.idx_3_r[smp];
    assign same_trig[smp] =
        u_gold.g_smp[smp].u_sincos.sin_r == u_mutant.g_smp[smp].u_sincos.sin_r &&
        u_gold.g_smp[smp].u_sincos.cos_r == u_mutant.g_smp[smp].u_sincos.cos_r;
    assign same_product[smp] =
        u_gold.g_smp[smp].u_rot_x.re_cos_r == u_mutant.g_smp[smp].u_rot_x.re_cos_r &&
        u_gold.g_smp[smp].u_rot_x.im_sin_r == u_mutant.g_smp[smp].u_rot_x.im_sin_r &&
        u_gold.g_smp[smp].u_rot_x.im_cos_r == u_mutant.g_smp[smp].u_rot_x.im_cos_r &&
        u_gold.g_smp[smp].u_rot_x.re_sin_r == u_mutant.g_smp[smp].u_rot_x.re_sin_r &&
        u_gold.g_smp[smp].u_rot_y.re_cos_r == u_mutant.g_smp[smp].u_rot_y.re_cos_r &&
        u_gold.g_smp[smp].u_rot_y.im_sin_r == u_mutant.g_smp[smp].u_rot_y.im_sin_r &&
        u_gold.g_smp[smp].u_rot_y.im_cos_r == u_mutant.g_smp[smp].u_rot_y.im_cos_r &&
        u_gold.g_smp[smp].u_rot_y.re_sin_r == u_mutant.g_smp[smp].u_rot_y.re_sin_r;
    assign same_sample[smp] =
        u_gold.g_smp[smp].u_rot_x.smp_r == u_mutant.g_smp[smp].u_rot_x.smp_r &&
        u_gold.g_smp[smp].u_rot_y.smp_r == u_mutant.g_smp[smp].u_rot_y.smp_r;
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
  // Reset (i_rst_n must be held low after power-up).
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (same_control && same_coarse && same_cordic);
      assume (same_fine && same_integral && same_integral_next && same_freq_next);
      assume (gold_settle == mutant_settle);
      assume (same_freq_1 && &same_step && &same_index && &same_trig);
      assume (&same_product && &same_sample);
    end
  end

  // Drift on time: ap_not_late of orm_cfo_fine in the sources, with its
  // disable iff (!i_rst_n), on the signals of that instance. Source: Ormoc-MLSE
  // specification, section Fine frequency loop (the drift of segment k reaches
  // orm_cfo at least six clocks before the first beat of segment k + FINE_D).
  always_comb begin
    if (i_rst_n) begin
      assume (!(u_gold.u_fine.late && !u_gold.u_fine.flush));
    end
  end

  // A task of the induction step takes only the steps from a state whose
  // valid_d_r[3] equals ORM_SPLIT, so the rotator inputs are equal in one task
  // and the products go unchecked in the other. The flag is registered, so the
  // assumption binds the first state of the step and leaves the base case
  // unbound.
`ifdef ORM_SPLIT
  logic split_r;

  always_ff @(posedge i_clk) begin
    split_r <= u_gold.valid_d_r[3];
  end

  always_comb begin
    assume (split_r == `ORM_SPLIT);
  end
`endif

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Control and status outputs are compared on every clock after the first,
  // and the data only under their valid.
  always_comb begin
    if (!first_r) begin
      assert (gold_valid == mutant_valid);
      assert (gold_stream_end == mutant_stream_end);
      assert (gold_coarse_valid == mutant_coarse_valid);
      assert (gold_freq == mutant_freq);
      assert (gold_ev_coarse == mutant_ev_coarse);
      if (gold_valid) begin
        assert (gold_tag == mutant_tag);
        assert (gold_x == mutant_x);
        assert (gold_y == mutant_y);
      end
      if (gold_coarse_valid) begin
        assert (gold_coarse_df == mutant_coarse_df);
        assert (gold_coarse_epoch == mutant_coarse_epoch);
      end
    end
  end

  // ===========================================================================
  // Lemmas
  // ===========================================================================

  always_comb begin
    assert (same_control && same_coarse && same_cordic);
    assert (same_fine);
    assert (first_r || settle_pair);
    assert (first_r || u_gold.u_fine.count_r == '0 || u_gold.u_fine.coarse_seen_r);
    assert (!u_gold.u_fine.coarse_seen_r || same_integral);
    assert (u_gold.u_fine.count_r == '0 || gold_settle == 3'd0 || same_integral_next);
    assert (!(u_gold.u_fine.o_apply || u_mutant.u_fine.o_apply) || same_freq_next);
  end

  // A stage of the NCO and rotator pipeline can differ only after a reset
  // clock on which the mutant applied an update, and its valid is low then.
  always_comb begin
    assert (!u_gold.valid_d_r[0] || same_freq_1);
    assert (!u_gold.valid_d_r[1] || &same_step);
    assert (!u_gold.valid_d_r[2] || &same_index);
    assert (!u_gold.valid_d_r[3] || &same_trig);
    assert (!u_gold.valid_d_r[4] || &same_product);
  end

  // ===========================================================================
  // Settle logic and data in use
  // ===========================================================================

  // beat derotated with an update of the fine loop, on its way to link C
  logic [STAGES-1:0] fine_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_beat_r <= '0;
    end else begin
      fine_beat_r <= {fine_beat_r[STAGES-2:0], u_gold.fine_apply && u_mutant.fine_apply};
    end
  end

  always_comb begin
    cover (i_rst_n && u_gold.u_fine.head_check && gold_settle != mutant_settle);
    cover (i_rst_n && u_gold.fine_apply && u_mutant.fine_apply);
    cover (!first_r && fine_beat_r[STAGES-1] && gold_valid && gold_x != '0);
  end

endmodule

// verilog_format: off
config orm_formal_cfo_miter_cfg;
  design work.orm_formal_cfo_miter;
  default liblist work;
  instance orm_formal_cfo_miter.u_gold liblist gold work;
endconfig
// verilog_format: on
