// =============================================================================
// orm_tap.sv : tap acquisition, tracking and retrain control
// =============================================================================

module orm_tap
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_meq_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  orm_cfg_t                         i_cfg,
    // link C
    input  logic                             i_valid,
    input  orm_tag_t                         i_tag,
    input  orm_drot_vec_t                    i_x,
    input  orm_drot_vec_t                    i_y,
    input  logic                             i_stream_end,
    // from orm_cfo
    input  logic                             i_coarse_valid,
    input  orm_freq_t                        i_coarse_df,
    input  logic           [    EPOCH_W-1:0] i_coarse_epoch,
    // to and from orm_meq
    output logic                             o_sb_wr,
    output orm_tap_set_t                     o_sb_taps,
    output logic                             o_swap_req,
    output orm_seg_id_t                      o_swap_id,
    output logic                             o_swap_good,
    input  logic                             i_swap_ack,
    input  logic                             i_rgr_valid,
    input  orm_seg_id_t                      i_rgr_id,
    input  orm_rgr_win_t                     i_rgr_x,
    input  orm_rgr_win_t                     i_rgr_y,
    // link E and segment report from orm_cpr
    input  logic                             i_rot_valid,
    input  orm_tag_t                         i_rot_tag,
    input  orm_sym_vec_t                     i_rot_x,
    input  orm_sym_vec_t                     i_rot_y,
    input  orm_phase_vec_t                   i_rot_phase,
    input  logic                             i_rpt_valid,
    input  logic           [  SEG_IDX_W-1:0] i_rpt_seg,
    input  logic           [    EPOCH_W-1:0] i_rpt_epoch,
    input  logic                             i_rpt_good,
    input  logic                             i_rpt_slip,
    input  orm_trk_phase_t                   i_rpt_phase,
    input  logic           [PILOT_MSE_W-1:0] i_pilot_mse,
    // decisions from orm_bcjr, ahead of the output FIFO
    input  logic                             i_dec_valid,
    input  orm_tag_t                         i_dec_tag,
    input  orm_dec_vec_t   [    NUM_DIM-1:0] i_dec,
    // tracking targets from orm_tgt
    input  orm_trk_tgt_t   [            1:0] i_trk_bank,
    // from orm_csr
    input  logic                             i_retrain_req,
    // to orm_cfo, orm_frm and orm_mon
    output logic                             o_coarse_req,
    output logic                             o_retrain,
    output logic                             o_ev_acq_done,
    output logic                             o_ev_acq_fail,
    output logic                             o_ev_diverge,
    output logic                             o_pilot_hold,
    output logic           [      MSE_W-1:0] o_mse
);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic          in_valid_r;
  logic          in_end_r;
  orm_tag_t      in_tag_r;
  orm_drot_vec_t in_x_r;
  orm_drot_vec_t in_y_r;

  always_ff @(posedge i_clk) begin
    in_tag_r <= i_tag;
    in_x_r   <= i_x;
    in_y_r   <= i_y;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_end_r   <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_end_r   <= i_stream_end;
    end
  end

  // ===========================================================================
  // Configuration banks
  // ===========================================================================

  orm_tap_bank_t [        1:0] bank_r;
  orm_trk_bank_t [        1:0] trk_bank_r;
  orm_tap_bank_t               cfg_bank;
  orm_trk_bank_t               cfg_trk_bank;
  logic                        stream_on_r;
  logic          [EPOCH_W-1:0] last_epoch_r;

  assign cfg_bank = '{
          mu_acq_log2: i_cfg.mu_acq_log2,
          acq_max_pass: i_cfg.acq_max_pass,
          acq_mse_thr: i_cfg.acq_mse_thr,
          train_three_tap: i_cfg.train_three_tap,
          train_h: i_cfg.train_h,
          tgt_ls_mode: i_cfg.tgt_ls_mode,
          tgt_three_tap: i_cfg.tgt_three_tap,
          tgt_h: i_cfg.tgt_h
      };

  assign cfg_trk_bank = '{
          mu_trk_log2: i_cfg.mu_trk_log2,
          leak_log2: i_cfg.leak_log2,
          dd_en: i_cfg.dd_en,
          mu_dd_log2: i_cfg.mu_dd_log2,
          div_mse_thr: i_cfg.div_mse_thr,
          div_run: i_cfg.div_run
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_on_r <= 1'b0;
    end else if (in_valid_r) begin
      stream_on_r <= 1'b1;
    end else if (in_end_r) begin
      stream_on_r <= 1'b0;
    end
  end

  // A new epoch whose target differs from the last one starts a retrain. The
  // training target takes no part in fixed mode, so there it is left out.
  orm_tap_bank_t last_bank;
  logic          new_epoch;
  logic          target_changed;

  assign last_bank = bank_r[last_epoch_r[0]];
  assign new_epoch = in_valid_r && stream_on_r && in_tag_r.epoch != last_epoch_r;

  always_comb begin
    target_changed = cfg_bank.tgt_ls_mode != last_bank.tgt_ls_mode ||
        cfg_bank.tgt_three_tap != last_bank.tgt_three_tap ||
        (cfg_bank.tgt_ls_mode && cfg_bank.train_h != last_bank.train_h) ||
        (cfg_bank.tgt_ls_mode && cfg_bank.train_three_tap != last_bank.train_three_tap) ||
        (!cfg_bank.tgt_ls_mode && cfg_bank.tgt_h != last_bank.tgt_h);
  end

  // Between streams the chain is empty, and both banks follow the committed set.
  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      last_epoch_r <= in_tag_r.epoch;
      if (!stream_on_r || in_tag_r.epoch != last_epoch_r) begin
        bank_r[in_tag_r.epoch[0]]     <= cfg_bank;
        trk_bank_r[in_tag_r.epoch[0]] <= cfg_trk_bank;
      end
    end else if (!stream_on_r) begin
      bank_r[0]     <= cfg_bank;
      bank_r[1]     <= cfg_bank;
      trk_bank_r[0] <= cfg_trk_bank;
      trk_bank_r[1] <= cfg_trk_bank;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  orm_tap_state_e                    state_r;
  orm_tap_outcome_e                  outcome_r;
  orm_tap_outcome_e                  req_outcome_r;
  orm_tap_req_e                      req_kind_r;
  orm_tap_req_e                      touch_kind_r;
  logic                              write_pending_r;
  logic                              touch_pending_r;
  orm_seg_id_t                       touch_id_r;
  logic                              req_r;
  orm_seg_id_t                       req_id_r;
  logic                              req_good_r;
  logic             [    PASS_W-1:0] pass_r;
  logic             [   EPOCH_W-1:0] acq_epoch_r;
  orm_freq_t                         df_r;
  orm_dim_taps_t                     acq_target_r;
  orm_tap_bank_t                     coarse_bank;
  orm_trk_tgt_t                      coarse_trk;
  orm_tap_set_t                      working_r;
  logic                              retrain_r;
  logic                              coarse_req_r;
  logic                              ev_done_r;
  logic             [     MSE_W-1:0] mse_r;
  orm_tap_bank_t                     acq_bank;
  logic             [    PASS_W-1:0] pass_max;
  logic                              phase_start;
  logic                              phase_done;
  logic                              phase_busy;
  orm_tap_t         [   NUM_POL-1:0] phase_centre;
  logic                              phase_rd_en;
  logic             [CAP_ADDR_W-1:0] phase_rd_addr;
  logic                              pass_rd_en;
  logic             [CAP_ADDR_W-1:0] pass_rd_addr;
  logic                              pass_start;
  logic                              pass_done;
  logic                              pass_busy;
  logic             [     MSE_W-1:0] pass_mse;
  orm_tap_norm_t                     pass_norm;
  orm_tap_set_t                      pass_taps;
  logic                              retarget;
  logic                              capture_ok;
  logic                              touched;
  logic                              clear;
  logic                              acq_write;
  logic                              touch_write;
  logic                              track_write;
  logic                              write_now;
  orm_seg_id_t                       slot_id;
  orm_seg_id_t                       in_id;
  logic                              tracking;
  logic                              track_start;
  logic                              track_valid;
  logic                              track_retrain;
  orm_seg_id_t                       track_id;
  orm_tap_set_t                      track_taps;
  logic                              track_decided;
  orm_seg_id_t                       track_decided_id;

  // A unit touched by blanking or loss of signal ends acquisition and tracking.
  assign touched  = in_valid_r && in_tag_r.first && !in_tag_r.good;
  assign retarget = new_epoch && target_changed && state_r != TAP_WAIT;
  assign clear    = in_end_r || touched || retarget;
  assign in_id   = orm_seg_id(in_tag_r.epoch, in_tag_r.seg);

  assign acq_bank    = bank_r[acq_epoch_r[0]];
  assign pass_max    = (acq_bank.acq_max_pass == '0) ? PASS_W'(1) : acq_bank.acq_max_pass;
  assign tracking    = (state_r == TAP_TRACK) || (state_r == TAP_RETRAIN);
  assign touch_write = touch_pending_r && !req_r;
  assign acq_write   = write_pending_r && !req_r && !touch_pending_r;
  assign track_write = tracking && track_valid && !req_r;
  assign write_now   = touch_write || acq_write || track_write;

  // ===========================================================================
  // Capture
  // ===========================================================================

  localparam int CAPTURE_COUNT_W = $clog2(PRE_BEATS + 1);

  logic                       capture_wr;
  logic [        EPOCH_W-1:0] capture_epoch_r;
  logic [CAPTURE_COUNT_W-1:0] capture_count_r;
  logic                       capture_whole_r;
  logic                       capture_rd_en;
  logic [     CAP_ADDR_W-1:0] capture_rd_addr;
  logic [     CAP_WORD_W-1:0] capture_rd_data;

  assign capture_wr = (state_r == TAP_WAIT) && in_valid_r && in_tag_r.pre && in_tag_r.good;
  assign capture_ok = capture_whole_r && capture_epoch_r == i_coarse_epoch;

  orm_ram_1r1w #(
      .WORDS(CAP_WORDS),
      .WIDTH(CAP_WORD_W)
  ) u_capture (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (capture_rd_en),
      .i_rd_addr(capture_rd_addr),
      .o_rd_data(capture_rd_data),
      .i_wr_en  (capture_wr),
      .i_wr_addr(CAP_ADDR_W'(in_tag_r.beat)),
      .i_wr_data({in_y_r, in_x_r})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || touched) begin
      capture_count_r <= '0;
      capture_whole_r <= 1'b0;
    end else if (capture_wr) begin
      capture_count_r <= in_tag_r.first ? CAPTURE_COUNT_W'(1) : capture_count_r + 1'b1;
      capture_whole_r <= in_tag_r.last && !in_tag_r.first && capture_count_r == CAPTURE_COUNT_W'(PRE_BEATS - 1);
    end else if (state_r != TAP_WAIT) begin
      capture_count_r <= '0;
      capture_whole_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture_wr && in_tag_r.first) begin
      capture_epoch_r <= in_tag_r.epoch;
    end
  end

  // ===========================================================================
  // Initial phase
  // ===========================================================================

  // The phase step starts in the clock of the coarse estimate, because pass
  // 1 has only a few clocks to spare before its slot at full size.
  assign phase_start = !clear && state_r == TAP_WAIT && i_coarse_valid && capture_ok;

  orm_tap_phase u_phase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_start      (phase_start),
      .i_df         (i_coarse_df),
      .i_target     (acq_target_r),
      .o_cap_rd_en  (phase_rd_en),
      .o_cap_rd_addr(phase_rd_addr),
      .i_cap_rd_data(capture_rd_data),
      .o_busy       (phase_busy),
      .o_done       (phase_done),
      .o_centre     (phase_centre)
  );

  function automatic orm_tap_set_t turned_set(input orm_tap_t [NUM_POL-1:0] centre);
    orm_tap_set_t taps;
    taps = '0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      taps[pol][pol][FIR_CENTRE] = centre[pol];
    end
    return taps;
  endfunction

  // the pass and the phase step never read the capture together
  assign capture_rd_en   = phase_rd_en || pass_rd_en;
  assign capture_rd_addr = phase_rd_en ? phase_rd_addr : pass_rd_addr;

  // ===========================================================================
  // LMS pass
  // ===========================================================================

  // segment of the current pass
  always_comb begin
    slot_id = {acq_epoch_r, SEG_IDX_W'(ACQ_FIRST_SLOT + (int'(pass_r) - 1) * ACQ_SLOT_STEP)};
  end

  orm_tap_pass u_pass (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_start      (pass_start),
      .i_df         (df_r),
      .i_taps       (working_r),
      .i_target     (acq_target_r),
      .i_bank       (acq_bank),
      .o_cap_rd_en  (pass_rd_en),
      .o_cap_rd_addr(pass_rd_addr),
      .i_cap_rd_data(capture_rd_data),
      .o_busy       (pass_busy),
      .o_done       (pass_done),
      .o_mse        (pass_mse),
      .o_norm       (pass_norm),
      .o_taps       (pass_taps)
  );

  // ===========================================================================
  // Tracking
  // ===========================================================================

  assign track_start   = req_r && i_swap_ack && req_kind_r == REQ_ACQ && req_outcome_r == OUT_ACQUIRED;

  orm_tap_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_start      (track_start && !clear),
      .i_start_taps (working_r),
      .i_start_norm (pass_norm),
      .i_trk_tgt    (i_trk_bank),
      .i_acq_bank   (bank_r),
      .i_trk_bank   (trk_bank_r),
      .i_retrain_req(i_retrain_req),
      .i_valid      (in_valid_r),
      .i_tag        (in_tag_r),
      .i_x          (in_x_r),
      .i_y          (in_y_r),
      .i_rgr_valid  (i_rgr_valid),
      .i_rgr_id     (i_rgr_id),
      .i_rgr_x      (i_rgr_x),
      .i_rgr_y      (i_rgr_y),
      .i_rot_valid  (i_rot_valid),
      .i_rot_tag    (i_rot_tag),
      .i_rot_x      (i_rot_x),
      .i_rot_y      (i_rot_y),
      .i_rot_phase  (i_rot_phase),
      .i_rpt_valid  (i_rpt_valid),
      .i_rpt_seg    (i_rpt_seg),
      .i_rpt_epoch  (i_rpt_epoch),
      .i_rpt_good   (i_rpt_good),
      .i_rpt_slip   (i_rpt_slip),
      .i_rpt_phase  (i_rpt_phase),
      .i_pilot_mse  (i_pilot_mse),
      .i_dec_valid  (i_dec_valid),
      .i_dec_tag    (i_dec_tag),
      .i_dec        (i_dec),
      .o_upd_valid  (track_valid),
      .o_upd_retrain(track_retrain),
      .o_upd_id     (track_id),
      .o_upd_taps   (track_taps),
      .i_upd_take   (track_write),
      .o_retrain    (track_decided),
      .o_retrain_id (track_decided_id),
      .o_ev_diverge (o_ev_diverge),
      .o_ev_acq_fail(o_ev_acq_fail)
  );

  // ===========================================================================
  // Pilot-check hold
  // ===========================================================================

  // Segments k + 1 to k + D_DD - 1 of a retrain outcome still leave valid
  // with the diverged taps, so their pilot checks are kept from the framer.
  logic        pilot_hold_r;
  orm_seg_id_t hold_last_id_r;
  orm_seg_id_t rpt_id;

  assign rpt_id = orm_seg_id(i_rpt_epoch, i_rpt_seg);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_end_r) begin
      pilot_hold_r <= 1'b0;
    end else if (track_decided) begin
      pilot_hold_r <= 1'b1;
    end else if (i_rpt_valid && rpt_id == hold_last_id_r) begin
      pilot_hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_decided) begin
      hold_last_id_r <= track_decided_id + orm_seg_id_t'(D_DD - 1);
    end
  end

  assign o_pilot_hold = pilot_hold_r;

  // ===========================================================================
  // Control
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= TAP_WAIT;
      outcome_r       <= OUT_NONE;
      req_outcome_r   <= OUT_NONE;
      req_kind_r      <= REQ_ACQ;
      write_pending_r <= 1'b0;
      touch_pending_r <= 1'b0;
      req_r           <= 1'b0;
      pass_r          <= '0;
      pass_start      <= 1'b0;
      working_r       <= orm_tap_init();
      retrain_r       <= 1'b0;
      coarse_req_r    <= 1'b0;
      ev_done_r       <= 1'b0;
    end else if (in_end_r) begin
      state_r         <= TAP_WAIT;
      write_pending_r <= 1'b0;
      touch_pending_r <= 1'b0;
      req_r           <= 1'b0;
      pass_start      <= 1'b0;
      retrain_r       <= 1'b0;
      coarse_req_r    <= 1'b0;
      ev_done_r       <= 1'b0;
    end else if (touched) begin
      // the initial set goes in with quality 0 at the next segment
      state_r         <= TAP_WAIT;
      write_pending_r <= 1'b0;
      touch_pending_r <= 1'b1;
      touch_kind_r    <= REQ_TOUCH;
      touch_id_r      <= in_tag_r.pre ? orm_seg_id(in_tag_r.epoch, '0) : in_id + 1'b1;
      req_r           <= 1'b0;
      pass_start      <= 1'b0;
      coarse_req_r    <= 1'b1;
      ev_done_r       <= 1'b0;
      if (state_r != TAP_WAIT) begin
        retrain_r <= 1'b1;
      end
    end else if (retarget) begin
      // the coarse estimate is requested once segment 0 of the epoch is in
      state_r         <= TAP_WAIT;
      write_pending_r <= 1'b0;
      touch_pending_r <= 1'b1;
      touch_kind_r    <= REQ_RETRAIN;
      touch_id_r      <= in_tag_r.pre ? orm_seg_id(in_tag_r.epoch, '0) : in_id + 1'b1;
      req_r           <= 1'b0;
      pass_start      <= 1'b0;
      coarse_req_r    <= 1'b0;
      ev_done_r       <= 1'b0;
      retrain_r       <= 1'b1;
    end else begin
      pass_start   <= 1'b0;
      coarse_req_r <= 1'b0;
      ev_done_r    <= 1'b0;

      // coarse estimate starts an acquisition on its own capture
      if (state_r == TAP_WAIT && i_coarse_valid) begin
        if (capture_ok) begin
          state_r <= TAP_RUN;
          pass_r  <= PASS_W'(1);
        end else begin
          coarse_req_r <= 1'b1;
        end
      end

      // pass 1 starts from the turned set
      if (state_r == TAP_RUN && phase_done) begin
        working_r  <= turned_set(phase_centre);
        pass_start <= 1'b1;
      end

      // the last pass gives the acquired set
      if (state_r == TAP_RUN && pass_done) begin
        write_pending_r <= 1'b1;
        working_r       <= pass_taps;
        outcome_r       <= (pass_r >= pass_max) ? OUT_ACQUIRED : OUT_CONTINUE;
      end

      // a retrain outcome leaves tracking once its swap is carried out
      if (state_r == TAP_TRACK && track_decided) begin
        state_r   <= TAP_RETRAIN;
        retrain_r <= 1'b1;
      end

      // standby write, then the request for its segment
      if (touch_write) begin
        touch_pending_r <= 1'b0;
        req_r           <= 1'b1;
        req_kind_r      <= touch_kind_r;
        req_id_r        <= touch_id_r;
        req_good_r      <= 1'b0;
      end else if (acq_write) begin
        write_pending_r <= 1'b0;
        req_r           <= 1'b1;
        req_kind_r      <= REQ_ACQ;
        req_id_r        <= slot_id;
        req_good_r      <= (outcome_r == OUT_ACQUIRED);
        req_outcome_r   <= outcome_r;
        if (outcome_r == OUT_CONTINUE) begin
          pass_r     <= pass_r + 1'b1;
          pass_start <= 1'b1;
        end
      end else if (track_write) begin
        req_r      <= 1'b1;
        req_kind_r <= track_retrain ? REQ_RETRAIN : REQ_UPDATE;
        req_id_r   <= track_id;
        req_good_r <= !track_retrain;
      end

      if (req_r && i_swap_ack) begin
        req_r <= 1'b0;
        if (req_kind_r == REQ_ACQ && req_outcome_r == OUT_ACQUIRED) begin
          state_r   <= TAP_TRACK;
          retrain_r <= 1'b0;
          ev_done_r <= 1'b1;
        end else if (req_kind_r == REQ_RETRAIN) begin
          state_r      <= TAP_WAIT;
          coarse_req_r <= 1'b1;
        end
      end
    end
  end

  // Fixed mode acquires to the monic fixed target that tracking then follows.
  assign coarse_bank = bank_r[i_coarse_epoch[0]];
  assign coarse_trk  = i_trk_bank[i_coarse_epoch[0]];

  always_ff @(posedge i_clk) begin
    if (state_r == TAP_WAIT && i_coarse_valid) begin
      acq_epoch_r <= i_coarse_epoch;
      df_r        <= i_coarse_df;
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int tap = 0; tap < TGT_TAPS; tap++) begin
          if (coarse_bank.tgt_ls_mode) begin
            acq_target_r[dim][tap] <= (tap < TGT_TAPS - 1 || coarse_bank.train_three_tap) ?
                coarse_bank.train_h[tap] : '0;
          end else begin
            acq_target_r[dim][tap] <= (tap < TGT_TAPS - 1 || coarse_bank.tgt_three_tap) ?
                coarse_trk.c[dim][tap] : '0;
          end
        end
      end
    end
    if (state_r == TAP_RUN && pass_done) begin
      mse_r <= pass_mse;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    if (touch_write || (track_write && track_retrain)) begin
      o_sb_taps = orm_tap_init();
    end else if (track_write) begin
      o_sb_taps = track_taps;
    end else begin
      o_sb_taps = working_r;
    end
  end

  assign o_sb_wr       = write_now;
  assign o_swap_req    = req_r;
  assign o_swap_id     = req_id_r;
  assign o_swap_good   = req_good_r;
  assign o_coarse_req  = coarse_req_r;
  assign o_retrain     = retrain_r;
  assign o_ev_acq_done = ev_done_r;
  assign o_mse         = mse_r;

  // Only the acquisition fields of the set and a few tag fields are read.
  logic unused_fields;
  assign unused_fields = ^{i_cfg, in_tag_r, last_bank, coarse_bank, coarse_trk.three_tap};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // latest segment whose first beat has reached orm_tap and orm_meq
  orm_seg_id_t seen_id_r;
  logic        seen_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_end_r) begin
      seen_valid_r <= 1'b0;
    end else if (in_valid_r && in_tag_r.first && !in_tag_r.pre) begin
      seen_valid_r <= 1'b1;
      seen_id_r    <= in_id;
    end
  end

  ap_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sb_wr |-> !req_r)
  else $error("orm_tap: standby written with a request outstanding");

  ap_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {touch_write, acq_write, track_write}
  ))
  else $error("orm_tap: two standby writes on one clock");

  ap_request_until_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_r && !i_swap_ack && !clear |=> req_r && $stable(
      req_id_r
  ))
  else $error("orm_tap: request changed before its acknowledge");

  ap_done_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_done |-> state_r == TAP_RUN)
  else $error("orm_tap: pass result outside an acquisition");

  ap_pass_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start |-> !pass_busy)
  else $error("orm_tap: pass started while the last one runs");

  ap_phase_done_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_done |-> state_r == TAP_RUN)
  else $error("orm_tap: phase step result outside an acquisition");

  ap_one_capture_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(phase_rd_en && pass_rd_en))
  else $error("orm_tap: phase step and pass read the capture together");

  ap_pass_after_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start |-> !phase_busy)
  else $error("orm_tap: pass started during the phase step");

  ap_track_outcome_in_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_valid |-> tracking)
  else $error("orm_tap: tracking outcome outside tracking");

  // a pass result must be written before the segment of its slot reaches orm_meq
  ap_slot_in_superframe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    acq_write |-> int'(slot_id[SEG_IDX_W-1:0]) < SEG_PER_SF)
  else $error("orm_tap: acquisition slot outside the superframe");

  ap_slot_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    acq_write && in_valid_r && in_tag_r.first && !in_tag_r.pre |->
      orm_seg_before(
      in_id, slot_id
  ))
  else $error("orm_tap: pass result later than its segment");

  // a tracking outcome must be written before its segment's first beat arrives
  ap_update_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_write && seen_valid_r |-> orm_seg_before(
      seen_id_r, track_id
  ) && !(in_valid_r && in_tag_r.first && !in_tag_r.pre && in_id == track_id))
  else $error("orm_tap: tracking update later than its segment");

  ap_touch_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    touch_write && in_valid_r && in_tag_r.first && !in_tag_r.pre |->
      orm_seg_before(
      in_id, touch_id_r
  ))
  else $error("orm_tap: swap after a touched unit later than its segment");
`endif

endmodule
