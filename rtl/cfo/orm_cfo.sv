// =============================================================================
// orm_cfo.sv : coarse frequency offset and NCO derotator
// =============================================================================

module orm_cfo
  import orm_pkg::*;
  import orm_cfo_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  orm_cfg_t                      i_cfg,
    // link B
    input  logic                          i_valid,
    input  orm_tag_t                      i_tag,
    input  orm_rx_vec_t                   i_x,
    input  orm_rx_vec_t                   i_y,
    input  orm_sync_state_e               i_sync_state,
    // from orm_tap and orm_cpr
    input  logic                          i_coarse_req,
    input  logic                          i_drift_valid,
    input  logic signed     [DRIFT_W-1:0] i_drift,
    input  orm_seg_id_t                   i_drift_id,
    input  logic                          i_drift_good,
    // link C
    output logic                          o_valid,
    output orm_tag_t                      o_tag,
    output orm_drot_vec_t                 o_x,
    output orm_drot_vec_t                 o_y,
    output logic                          o_stream_end,
    // to orm_tap and orm_mon
    output logic                          o_coarse_valid,
    output orm_freq_t                     o_coarse_df,
    output logic            [EPOCH_W-1:0] o_coarse_epoch,
    output orm_freq_t                     o_freq,
    output logic                          o_ev_coarse
);

  // ===========================================================================
  // Input register and stream end
  // ===========================================================================

  logic        in_valid_r;
  orm_tag_t    in_tag_r;
  orm_rx_vec_t in_x_r;
  orm_rx_vec_t in_y_r;
  logic        in_hunt_r;
  logic        last_was_last_r;
  logic        ended_r;
  logic        stream_end;

  always_ff @(posedge i_clk) begin
    in_tag_r <= i_tag;
    in_x_r   <= i_x;
    in_y_r   <= i_y;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_hunt_r  <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_hunt_r  <= (i_sync_state == SYNC_HUNT);
    end
  end

  // The framer finishes a segment in progress after it enters hunt, so the
  // stream ends only once hunt is seen after the last beat of a block.
  assign stream_end = in_hunt_r && !in_valid_r && last_was_last_r && !ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_was_last_r <= 1'b0;
      ended_r         <= 1'b1;
    end else if (in_valid_r) begin
      last_was_last_r <= in_tag_r.last;
      ended_r         <= 1'b0;
    end else if (stream_end) begin
      ended_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Coarse estimate control
  // ===========================================================================

  logic                      coarse_pending_r;
  logic                      estimate_wait_r;
  logic        [EPOCH_W-1:0] estimate_epoch_r;
  orm_freq_t                 freq_pre_r;
  logic                      apply_pending_r;
  orm_seg_id_t               apply_id_r;
  orm_freq_t                 freq_new_r;
  orm_freq_t                 freq_r;
  logic                      take;
  logic                      estimate_valid;
  orm_freq_t                 estimate_freq;
  logic                      seg_first;
  logic                      apply_now;
  orm_freq_t                 freq_beat;
  logic                      coarse_valid_r;
  logic                      fine_apply;
  orm_freq_t                 fine_freq;
  orm_freq_t                 coarse_df_r;
  logic                      ev_coarse_r;

  assign take = in_valid_r && in_tag_r.pre && in_tag_r.last && in_tag_r.matched && in_tag_r.good && coarse_pending_r;
  assign seg_first = in_valid_r && in_tag_r.first && !in_tag_r.pre;
  assign apply_now = seg_first && apply_pending_r && !orm_seg_before(
      orm_seg_id(in_tag_r.epoch, in_tag_r.seg), apply_id_r
  );
  assign freq_beat = apply_now ? freq_new_r : (fine_apply ? fine_freq : freq_r);

  orm_cfo_coarse u_coarse (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_pre  (in_tag_r.pre),
      .i_first(in_tag_r.first),
      .i_last (in_tag_r.last),
      .i_beat (in_tag_r.beat[PRE_BEAT_W-1:0]),
      .i_x    (in_x_r),
      .i_y    (in_y_r),
      .i_take (take),
      .o_valid(estimate_valid),
      .o_freq (estimate_freq)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_pending_r <= 1'b1;
      estimate_wait_r  <= 1'b0;
      apply_pending_r  <= 1'b0;
      freq_r           <= '0;
      coarse_valid_r   <= 1'b0;
      ev_coarse_r      <= 1'b0;
    end else begin
      coarse_valid_r <= 1'b0;
      ev_coarse_r    <= apply_now;

      if (in_valid_r) begin
        freq_r <= freq_beat;
      end
      if (apply_now) begin
        apply_pending_r <= 1'b0;
      end

      if (take) begin
        coarse_pending_r <= 1'b0;
        estimate_wait_r  <= 1'b1;
      end else if (estimate_valid && estimate_wait_r) begin
        estimate_wait_r <= 1'b0;
        apply_pending_r <= 1'b1;
        coarse_valid_r  <= 1'b1;
      end

      if (i_coarse_req) begin
        coarse_pending_r <= 1'b1;
      end

      if (stream_end) begin
        coarse_pending_r <= 1'b1;
        estimate_wait_r  <= 1'b0;
        apply_pending_r  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      estimate_epoch_r <= in_tag_r.epoch;
      freq_pre_r <= freq_r;
    end
    if (estimate_valid && estimate_wait_r) begin
      freq_new_r  <= estimate_freq;
      apply_id_r  <= {estimate_epoch_r, SEG_IDX_W'(CFO_APPLY_SEG)};
      coarse_df_r <= estimate_freq - freq_pre_r;
    end
  end

  assign o_coarse_valid = coarse_valid_r;
  assign o_coarse_df    = coarse_df_r;
  assign o_coarse_epoch = apply_id_r[SEG_ID_W-1-:EPOCH_W];
  assign o_freq         = freq_r;
  assign o_ev_coarse    = ev_coarse_r;

  // ===========================================================================
  // Phase accumulator
  // ===========================================================================

  orm_phase_acc_t theta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_r <= '0;
    end else if (in_valid_r) begin
      theta_r <= theta_r + (NCO_W'(freq_beat) << SMP_SHIFT);
    end
  end

  // ===========================================================================
  // Sample phases
  // ===========================================================================

  orm_freq_t      freq_1_r;
  orm_phase_acc_t theta_1_r;
  orm_phase_acc_t theta_2_r;
  orm_phase_acc_t step_2_r  [SMP_PER_CLK];
  orm_nco_idx_t   idx_3_r   [SMP_PER_CLK];

  localparam orm_phase_acc_t IDX_HALF = orm_phase_acc_t'(1) << (NCO_W - NCO_IDX_W - 1);

  always_ff @(posedge i_clk) begin
    freq_1_r  <= freq_beat;
    theta_1_r <= theta_r;
    theta_2_r <= theta_1_r;
    for (int smp = 0; smp < SMP_PER_CLK; smp++) begin
      step_2_r[smp] <= NCO_W'(freq_1_r) * NCO_W'(smp);
    end
    for (int smp = 0; smp < SMP_PER_CLK; smp++) begin
      idx_3_r[smp] <= NCO_IDX_W'((theta_2_r + step_2_r[smp] + IDX_HALF) >> (NCO_W - NCO_IDX_W));
    end
  end

  // ===========================================================================
  // Derotation
  // ===========================================================================

  localparam int DATA_STAGES = 4;  // input register to the rotators

  orm_rx_vec_t x_d_r[DATA_STAGES];
  orm_rx_vec_t y_d_r[DATA_STAGES];

  always_ff @(posedge i_clk) begin
    x_d_r[0] <= in_x_r;
    y_d_r[0] <= in_y_r;
    for (int stage = 1; stage < DATA_STAGES; stage++) begin
      x_d_r[stage] <= x_d_r[stage-1];
      y_d_r[stage] <= y_d_r[stage-1];
    end
  end

  for (genvar smp = 0; smp < SMP_PER_CLK; smp++) begin : g_smp
    orm_trig_t smp_sin;
    orm_trig_t smp_cos;

    orm_cfo_sincos u_sincos (
        .i_clk(i_clk),
        .i_idx(idx_3_r[smp]),
        .o_sin(smp_sin),
        .o_cos(smp_cos)
    );

    orm_cfo_rot u_rot_x (
        .i_clk(i_clk),
        .i_re (x_d_r[DATA_STAGES-1][smp].re),
        .i_im (x_d_r[DATA_STAGES-1][smp].im),
        .i_sin(smp_sin),
        .i_cos(smp_cos),
        .o_smp(o_x[smp])
    );

    orm_cfo_rot u_rot_y (
        .i_clk(i_clk),
        .i_re (y_d_r[DATA_STAGES-1][smp].re),
        .i_im (y_d_r[DATA_STAGES-1][smp].im),
        .i_sin(smp_sin),
        .i_cos(smp_cos),
        .o_smp(o_y[smp])
    );
  end

  // ===========================================================================
  // Valid, tag and stream end delay
  // ===========================================================================

  localparam int CTRL_STAGES = DATA_STAGES + 2;  // to the rotator outputs

  logic     valid_d_r[CTRL_STAGES];
  logic     end_d_r  [CTRL_STAGES];
  orm_tag_t tag_d_r  [CTRL_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < CTRL_STAGES; stage++) begin
        valid_d_r[stage] <= 1'b0;
        end_d_r[stage]   <= 1'b0;
      end
    end else begin
      valid_d_r[0] <= in_valid_r;
      end_d_r[0]   <= stream_end;
      for (int stage = 1; stage < CTRL_STAGES; stage++) begin
        valid_d_r[stage] <= valid_d_r[stage-1];
        end_d_r[stage]   <= end_d_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_d_r[0] <= in_tag_r;
    for (int stage = 1; stage < CTRL_STAGES; stage++) begin
      tag_d_r[stage] <= tag_d_r[stage-1];
    end
  end

  assign o_valid      = valid_d_r[CTRL_STAGES-1];
  assign o_tag        = tag_d_r[CTRL_STAGES-1];
  assign o_stream_end = end_d_r[CTRL_STAGES-1];

  // ===========================================================================
  // Fine loop
  // ===========================================================================

  orm_cfo_fine u_fine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_drift_valid (i_drift_valid),
      .i_drift       (i_drift),
      .i_drift_id    (i_drift_id),
      .i_drift_good  (i_drift_good),
      .i_kp          (i_cfg.cfo_kp),
      .i_ki          (i_cfg.cfo_ki),
      .i_gain_load   (in_valid_r && in_tag_r.pre && in_tag_r.first),
      .i_seg_first   (seg_first),
      .i_seg_id      (orm_seg_id(in_tag_r.epoch, in_tag_r.seg)),
      .i_coarse_apply(apply_now),
      .i_coarse_freq (freq_new_r),
      .i_coarse_id   (apply_id_r),
      .i_stream_end  (stream_end),
      .o_apply       (fine_apply),
      .o_freq        (fine_freq)
  );

  // only the loop gains of the set are read here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the estimate applies exactly at its segment
  ap_coarse_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply_now |-> orm_seg_id(
      in_tag_r.epoch, in_tag_r.seg
  ) == apply_id_r)
  else $error("orm_cfo: coarse frequency applied late");

  ap_estimate_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_first && estimate_wait_r |-> orm_seg_id(
      in_tag_r.epoch, in_tag_r.seg
  ) != {estimate_epoch_r, SEG_IDX_W'(CFO_APPLY_SEG)})
  else $error("orm_cfo: coarse estimate not ready at its segment");

  // the capture in orm_tap is whole before the estimate is reported
  ap_report_after_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> ##1 !o_coarse_valid [* CTRL_STAGES])
  else $error("orm_cfo: estimate reported before its preamble left");

  ap_no_valid_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_end |-> !in_valid_r)
  else $error("orm_cfo: stream end with a valid beat");
`endif

endmodule
