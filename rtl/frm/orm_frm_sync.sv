// =============================================================================
// orm_frm_sync.sv : sync state machine, position tags and output
// =============================================================================

module orm_frm_sync
  import orm_pkg::*;
  import orm_frm_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic            [PILOT_RUN_W-1:0] i_lof_pilot_run,
    input  logic                              i_valid,
    input  logic            [SYM_PER_CLK-1:0] i_pass,
    input  logic            [SYM_PER_CLK-1:0] i_peak,
    input  orm_corr_pair_t  [SYM_PER_CLK-1:0] i_corr,
    input  orm_rx_vec_t                       i_x,
    input  orm_rx_vec_t                       i_y,
    input  logic            [   GATE_DEPTH:0] i_flags,
    output orm_offset_t                       o_offset,
    input  orm_pilot_run_t  [    NUM_POL-1:0] i_pilots,
    output logic                              o_prbs_load,
    output logic                              o_prbs_next,
    input  logic                              i_pilot_valid,
    input  logic                              i_pilot_fail,
    output orm_gate_t                         o_gate,
    output logic                              o_valid,
    output orm_tag_t                          o_tag,
    output orm_rx_vec_t                       o_x,
    output orm_rx_vec_t                       o_y,
    output logic                              o_sf_start,
    output orm_sync_state_e                   o_sync_state,
    output logic                              o_corr_valid,
    output orm_corr_t                         o_corr_re,
    output orm_corr_t                         o_corr_im,
    output logic                              o_ev_relock,
    output logic                              o_ev_missed,
    output logic                              o_ev_lof,
    output logic                              o_stream_end
);

  localparam int MISS_LOF = 2;  // misses already counted when the third one ends the frame
  localparam int MISS_W = 2;
  localparam int FILL = FRM_DEPTH + 1;
  localparam int FILL_W = $clog2(FILL + 1);
  localparam int UNIT_MAX = (PRE_BEATS > SEG_BEATS) ? PRE_BEATS : SEG_BEATS;
  localparam int LAST_SEG = SEG_PER_SF - 1;

  localparam logic [BEAT_W-1:0] LAST_PRE_BEAT = BEAT_W'(PRE_BEATS - 1);
  localparam logic [BEAT_W-1:0] LAST_SEG_BEAT = BEAT_W'(SEG_BEATS - 1);

  // ===========================================================================
  // Framer state
  // ===========================================================================

  orm_sync_state_e                   state_r;
  orm_sync_state_e                   state_nxt;
  logic                              verified_r;
  logic                              verified_nxt;
  logic            [     MISS_W-1:0] miss_r;
  logic            [     MISS_W-1:0] miss_nxt;
  logic            [PILOT_RUN_W-1:0] run_r;
  logic            [PILOT_RUN_W-1:0] run_nxt;
  logic            [     FILL_W-1:0] fill_r;

  // stream position of the next beat at the gate
  logic                              active_r;
  logic                              active_nxt;
  logic                              stop_req_r;
  logic                              stop_req_nxt;
  orm_offset_t                       offset_r;
  logic                              pos_pre_r;
  logic            [     BEAT_W-1:0] pos_beat_r;
  logic            [  SEG_IDX_W-1:0] pos_seg_r;
  logic            [    EPOCH_W-1:0] epoch_r;
  orm_sync_state_e                   sf_state_r;
  logic                              sf_matched_r;
  logic                              good_r;
  orm_pilot_run_t  [    NUM_POL-1:0] seg_pilots_r;
  orm_hist_t       [    NUM_POL-1:0] seg_hist_r;

  // ===========================================================================
  // Gate decision
  // ===========================================================================

  logic                              hunt_ok;
  logic                              detect;
  orm_offset_t                       detect_offset;
  logic                              expected;
  logic                              matched;
  logic                              start;
  logic                              check;
  logic                              withhold;
  logic                              emit_beat;
  logic                              new_sf;
  orm_sync_state_e                   sf_state_new;
  logic                              ev_relock;
  logic                              ev_missed;
  logic                              ev_lof_frame;
  logic                              pilot_counted;
  logic                              pilot_lof;
  logic            [PILOT_RUN_W-1:0] run_inc;

  assign hunt_ok  = (fill_r == FILL_W'(FILL));
  assign expected = active_r && pos_pre_r && (pos_beat_r == '0);

  // lowest offset of the beat that is a peak
  always_comb begin
    detect        = 1'b0;
    detect_offset = '0;
    for (int a = SYM_PER_CLK - 1; a >= 0; a--) begin
      if (i_peak[a]) begin
        detect        = 1'b1;
        detect_offset = OFFSET_W'(a);
      end
    end
  end

  assign o_offset = active_r ? offset_r : detect_offset;
  assign matched  = start ? 1'b1 : i_pass[offset_r];

  always_comb begin
    start        = 1'b0;
    check        = 1'b0;
    withhold     = 1'b0;
    emit_beat    = 1'b0;
    state_nxt    = state_r;
    verified_nxt = verified_r;
    miss_nxt     = miss_r;
    sf_state_new = sf_state_r;
    ev_relock    = 1'b0;
    ev_missed    = 1'b0;
    ev_lof_frame = 1'b0;

    if (i_valid) begin
      if (active_r) begin
        if (stop_req_r && (pos_beat_r == '0)) begin
          withhold = 1'b1;
        end else if (expected) begin
          check = 1'b1;
          unique case (state_r)
            SYNC_VERIFY: begin
              if (!matched) begin
                withhold  = 1'b1;
                state_nxt = SYNC_HUNT;
              end else if (verified_r) begin
                state_nxt = SYNC_LOCK;
                miss_nxt  = '0;
                ev_relock = 1'b1;
              end else begin
                verified_nxt = 1'b1;
              end
            end
            SYNC_LOCK: begin
              if (!matched) begin
                state_nxt = SYNC_FLYWHEEL;
                miss_nxt  = MISS_W'(1);
                ev_missed = 1'b1;
              end
            end
            SYNC_FLYWHEEL: begin
              ev_missed = !matched;
              if (matched) begin
                state_nxt = SYNC_LOCK;
                miss_nxt  = '0;
              end else if (miss_r == MISS_W'(MISS_LOF)) begin
                withhold     = 1'b1;
                state_nxt    = SYNC_HUNT;
                ev_lof_frame = 1'b1;
              end else begin
                miss_nxt = miss_r + 1'b1;
              end
            end
            default: begin
              withhold = 1'b1;
            end
          endcase
          sf_state_new = state_nxt;
        end
        emit_beat = !withhold;
      end else if ((state_r == SYNC_HUNT) && hunt_ok && detect) begin
        start        = 1'b1;
        emit_beat    = 1'b1;
        state_nxt    = SYNC_VERIFY;
        verified_nxt = 1'b0;
        sf_state_new = SYNC_VERIFY;
      end
    end

    new_sf = start || (check && !withhold);
  end

  // ===========================================================================
  // Pilot check run
  // ===========================================================================

  assign pilot_counted = i_pilot_valid && ((state_r == SYNC_LOCK) || (state_r == SYNC_FLYWHEEL));
  assign run_inc = (run_r == '1) ? run_r : run_r + 1'b1;
  assign pilot_lof     = pilot_counted && i_pilot_fail && (i_lof_pilot_run != '0)
                      && (run_inc >= i_lof_pilot_run);

  always_comb begin
    run_nxt = run_r;
    if (pilot_counted) begin
      run_nxt = i_pilot_fail ? run_inc : '0;
    end
    if (pilot_lof || (state_nxt == SYNC_HUNT) || (state_nxt == SYNC_VERIFY)) begin
      run_nxt = '0;
    end
  end

  assign active_nxt   = withhold ? 1'b0 : (active_r || start);
  assign stop_req_nxt = active_nxt && (stop_req_r || pilot_lof);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= SYNC_HUNT;
      verified_r <= 1'b0;
      miss_r     <= '0;
      run_r      <= '0;
      fill_r     <= '0;
      active_r   <= 1'b0;
      stop_req_r <= 1'b0;
    end else begin
      state_r    <= pilot_lof ? SYNC_HUNT : state_nxt;
      verified_r <= verified_nxt;
      miss_r     <= (pilot_lof || (state_nxt == SYNC_HUNT)) ? '0 : miss_nxt;
      run_r      <= run_nxt;
      active_r   <= active_nxt;
      stop_req_r <= stop_req_nxt;
      if (i_valid && !hunt_ok) begin
        fill_r <= fill_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Position and superframe attributes
  // ===========================================================================

  logic                            cur_pre;
  logic            [   BEAT_W-1:0] cur_beat;
  logic            [SEG_IDX_W-1:0] cur_seg;
  logic                            cur_first;
  logic                            cur_last;
  logic            [  EPOCH_W-1:0] cur_epoch;
  logic                            cur_matched;
  orm_sync_state_e                 cur_state;
  logic                            cur_good;
  int                              unit_beats;
  logic                            unit_flagged;

  assign unit_beats  = cur_pre ? PRE_BEATS : SEG_BEATS;

  assign cur_pre     = start || pos_pre_r;
  assign cur_beat    = start ? '0 : pos_beat_r;
  assign cur_seg     = (start || pos_pre_r) ? '0 : pos_seg_r;
  assign cur_first   = (cur_beat == '0);
  assign cur_last    = cur_pre ? (cur_beat == LAST_PRE_BEAT) : (cur_beat == LAST_SEG_BEAT);
  assign cur_epoch   = new_sf ? epoch_r + 1'b1 : epoch_r;
  assign cur_matched = new_sf ? matched : sf_matched_r;
  assign cur_state   = new_sf ? sf_state_new : sf_state_r;
  assign cur_good    = cur_first ? !unit_flagged : good_r;

  // Stage k of the line holds the input beat GATE_DEPTH - k beats after the
  // gate beat, so a unit's first beat sees the flags of all its input beats.
  always_comb begin
    unit_flagged = 1'b0;
    for (int k = 0; k <= GATE_DEPTH; k++) begin
      if ((GATE_DEPTH - k) < unit_beats) begin
        unit_flagged = unit_flagged || i_flags[k];
      end else if (((GATE_DEPTH - k) == unit_beats) && (o_offset != '0)) begin
        unit_flagged = unit_flagged || i_flags[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r     <= '0;
      pos_pre_r    <= 1'b1;
      pos_beat_r   <= '0;
      pos_seg_r    <= '0;
      epoch_r      <= '0;
      sf_state_r   <= SYNC_HUNT;
      sf_matched_r <= 1'b0;
      good_r       <= 1'b0;
    end else if (emit_beat) begin
      if (start) begin
        offset_r <= detect_offset;
      end
      if (new_sf) begin
        epoch_r      <= cur_epoch;
        sf_state_r   <= sf_state_new;
        sf_matched_r <= matched;
      end
      good_r <= cur_good;
      if (!cur_last) begin
        pos_pre_r  <= cur_pre;
        pos_beat_r <= cur_beat + 1'b1;
        pos_seg_r  <= cur_seg;
      end else if (cur_pre) begin
        pos_pre_r  <= 1'b0;
        pos_beat_r <= '0;
        pos_seg_r  <= '0;
      end else begin
        pos_pre_r  <= (cur_seg == SEG_IDX_W'(LAST_SEG));
        pos_beat_r <= '0;
        pos_seg_r  <= cur_seg + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Pilots and history
  // ===========================================================================

  orm_pilot_run_t [NUM_POL-1:0] cur_pilots;
  orm_hist_t      [NUM_POL-1:0] cur_hist;
  orm_hist_t      [NUM_POL-1:0] pre_hist;
  logic                         seg_start;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      pre_hist[pol][0] = orm_pre_corner(pol, PRE_SYM - 2);
      pre_hist[pol][1] = orm_pre_corner(pol, PRE_SYM - 1);
    end
  end

  assign seg_start = emit_beat && !cur_pre && cur_first;

  always_comb begin
    cur_pilots = '0;
    cur_hist   = '0;
    if (!cur_pre) begin
      cur_pilots = cur_first ? i_pilots : seg_pilots_r;
      cur_hist   = seg_hist_r;
      if (cur_first) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          cur_hist[pol] = (cur_seg == '0) ? pre_hist[pol] : seg_pilots_r[pol][PILOT_SYM-1:1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_start) begin
      seg_pilots_r <= cur_pilots;
      seg_hist_r   <= cur_hist;
    end
  end

  // ===========================================================================
  // Output stage, one clock after the gate
  // ===========================================================================

  orm_tag_t        gate_tag;
  logic            t1_valid_r;
  logic            t1_sf_start_r;
  logic            t1_corr_valid_r;
  logic            t1_state_load_r;
  logic            t1_end_r;
  orm_sync_state_e t1_state_r;
  orm_tag_t        t1_tag_r;
  orm_rx_vec_t     t1_x_r;
  orm_rx_vec_t     t1_y_r;
  orm_corr_pair_t  t1_corr_r;

  always_comb begin
    gate_tag         = '0;
    gate_tag.pre     = cur_pre;
    gate_tag.first   = cur_first;
    gate_tag.last    = cur_last;
    gate_tag.beat    = cur_beat;
    gate_tag.seg     = cur_seg;
    gate_tag.epoch   = cur_epoch;
    gate_tag.matched = cur_matched;
    gate_tag.good    = cur_good;
    gate_tag.emit    = (cur_state == SYNC_LOCK) || (cur_state == SYNC_FLYWHEEL);
    gate_tag.pilots  = cur_pilots;
    gate_tag.hist    = cur_hist;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r      <= 1'b0;
      t1_sf_start_r   <= 1'b0;
      t1_corr_valid_r <= 1'b0;
      t1_state_load_r <= 1'b0;
      t1_end_r        <= 1'b0;
      t1_state_r      <= SYNC_HUNT;
    end else begin
      t1_valid_r      <= emit_beat;
      t1_sf_start_r   <= new_sf;
      t1_corr_valid_r <= new_sf && matched;
      t1_state_load_r <= new_sf || withhold;
      t1_end_r        <= withhold;
      t1_state_r      <= withhold ? SYNC_HUNT : sf_state_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_beat) begin
      t1_tag_r  <= gate_tag;
      t1_x_r    <= i_x;
      t1_y_r    <= i_y;
      t1_corr_r <= i_corr[o_offset];
    end
  end

  logic            out_valid_r;
  logic            out_corr_valid_r;
  orm_sync_state_e out_state_r;
  orm_tag_t        out_tag_r;
  orm_rx_vec_t     out_x_r;
  orm_rx_vec_t     out_y_r;
  orm_corr_t       out_corr_re_r;
  orm_corr_t       out_corr_im_r;
  logic            ev_relock_r;
  logic            ev_missed_r;
  logic            ev_lof_r;
  logic            stream_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r      <= 1'b0;
      out_corr_valid_r <= 1'b0;
      out_state_r      <= SYNC_HUNT;
      ev_relock_r      <= 1'b0;
      ev_missed_r      <= 1'b0;
      ev_lof_r         <= 1'b0;
      stream_end_r     <= 1'b0;
    end else begin
      out_valid_r      <= t1_valid_r;
      out_corr_valid_r <= t1_corr_valid_r;
      if (t1_state_load_r) begin
        out_state_r <= t1_state_r;
      end
      ev_relock_r <= ev_relock;
      ev_missed_r <= ev_missed;
      ev_lof_r    <= ev_lof_frame || pilot_lof;
      stream_end_r <= t1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      out_tag_r  <= t1_tag_r;
      out_x_r    <= t1_x_r;
      out_y_r    <= t1_y_r;
      out_corr_re_r <= t1_corr_r.re;
      out_corr_im_r <= t1_corr_r.im;
    end
  end

  assign o_valid      = out_valid_r;
  assign o_tag        = out_tag_r;
  assign o_x          = out_x_r;
  assign o_y          = out_y_r;
  assign o_sf_start   = t1_sf_start_r;
  assign o_sync_state = out_state_r;
  assign o_corr_valid = out_corr_valid_r;
  assign o_corr_re    = out_corr_re_r;
  assign o_corr_im    = out_corr_im_r;
  assign o_ev_relock  = ev_relock_r;
  assign o_ev_missed  = ev_missed_r;
  assign o_ev_lof     = ev_lof_r;
  assign o_stream_end = stream_end_r;

  // The pilot LFSR reloads once the new set is committed, on the clock after o_sf_start
  assign o_prbs_load  = out_valid_r && out_tag_r.pre && out_tag_r.first;
  assign o_prbs_next  = seg_start;

  // gate position for the pilot checks, from registers only
  always_comb begin
    o_gate        = '0;
    o_gate.active = active_r;
    o_gate.locked = (state_r == SYNC_LOCK) || (state_r == SYNC_FLYWHEEL);
    o_gate.pre    = pos_pre_r;
    o_gate.beat   = pos_beat_r;
    o_gate.seg    = pos_seg_r;
    o_gate.epoch  = epoch_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic                                     prev_valid_r;
  orm_tag_t                                 prev_tag_r;
  logic            [$clog2(UNIT_MAX+2)-1:0] stop_beats_r;
  logic                                     unused_prev;
  logic                                     lock_entry_ok;
  logic                                     preamble_out;
  logic                                     last_out_closed;
  orm_sync_state_e                          state_prev_r;
  orm_sync_state_e                          state_out_prev_r;
  logic                                     lock_entered;
  logic                                     hunt_left;

  localparam logic [$clog2(UNIT_MAX+2)-1:0] STOP_BEATS_MAX = $clog2(UNIT_MAX + 2)'(UNIT_MAX);

  assign unused_prev = ^prev_tag_r;
  assign lock_entry_ok   = check && matched
                        && ((state_r == SYNC_FLYWHEEL) || (state_r == SYNC_VERIFY && verified_r));
  assign preamble_out = o_valid && o_tag.pre && o_tag.first;
  assign last_out_closed = o_valid ? o_tag.last : (!prev_valid_r || prev_tag_r.last);
  assign lock_entered = (state_r == SYNC_LOCK) && (state_prev_r != SYNC_LOCK);
  assign hunt_left = (state_prev_r == SYNC_HUNT) && (state_r != SYNC_HUNT);

  ap_hunt_to_verify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hunt_left |-> state_r == SYNC_VERIFY)
  else $error("orm_frm_sync: left hunt for a state other than verify");

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      stop_beats_r <= '0;
      state_prev_r <= SYNC_HUNT;
      state_out_prev_r <= SYNC_HUNT;
    end else begin
      state_prev_r <= state_r;
      state_out_prev_r <= o_sync_state;
      if (o_valid) begin
        prev_valid_r <= 1'b1;
        prev_tag_r   <= o_tag;
      end
      if (!stop_req_r) begin
        stop_beats_r <= '0;
      end else if (i_valid) begin
        stop_beats_r <= stop_beats_r + 1'b1;
      end
    end
  end

  ap_lock_needs_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_entered |-> $past(lock_entry_ok))
  else $error("orm_frm_sync: lock without the required matches");

  ap_verify_from_hunt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hunt_left |-> $past(start))
  else $error("orm_frm_sync: left hunt without a detection");

  ap_third_miss_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (check && !matched && state_r == SYNC_FLYWHEEL && miss_r == MISS_W'(MISS_LOF))
      |=> (state_r == SYNC_HUNT) && !active_r)
  else $error("orm_frm_sync: third missed preamble kept the frame");

  ap_pilot_run_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_lof |=> state_r == SYNC_HUNT)
  else $error("orm_frm_sync: failed pilot run kept the frame");

  ap_stop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_beats_r <= STOP_BEATS_MAX)
  else $error("orm_frm_sync: stream ran on past the boundary after loss of frame");

  ap_hunt_stream_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active_r && state_r == SYNC_HUNT) |-> stop_req_r)
  else $error("orm_frm_sync: stream running in hunt without a stop");

  ap_no_check_in_hunt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check |-> state_r != SYNC_HUNT)
  else $error("orm_frm_sync: preamble check in hunt");

  ap_sf_start_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sf_start |=> o_valid && o_tag.pre && o_tag.first)
  else $error("orm_frm_sync: superframe start not followed by a preamble");

  ap_sf_start_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preamble_out |-> $past(o_sf_start))
  else $error("orm_frm_sync: preamble left without a superframe start");

  ap_tag_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_tag.first == (o_tag.beat == '0))
             && (o_tag.last == (o_tag.beat == (o_tag.pre ? LAST_PRE_BEAT : LAST_SEG_BEAT)))
             && (!o_tag.pre || o_tag.seg == '0))
  else $error("orm_frm_sync: tag flags disagree with the beat index");

  ap_tag_within_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && prev_valid_r && !prev_tag_r.last) |->
      (o_tag.pre == prev_tag_r.pre) && (o_tag.seg == prev_tag_r.seg)
      && (o_tag.beat == prev_tag_r.beat + 1'b1) && (o_tag.epoch == prev_tag_r.epoch))
  else $error("orm_frm_sync: beat out of sequence inside a preamble or segment");

  ap_tag_next_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && prev_valid_r && prev_tag_r.last && !o_tag.pre) |->
      o_tag.first && (o_tag.epoch == prev_tag_r.epoch)
      && (prev_tag_r.pre ? (o_tag.seg == '0) : (o_tag.seg == prev_tag_r.seg + 1'b1)))
  else $error("orm_frm_sync: segment out of sequence");

  ap_tag_preamble_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (preamble_out && prev_valid_r) |->
      prev_tag_r.last && (o_tag.epoch == prev_tag_r.epoch + 1'b1))
  else $error("orm_frm_sync: preamble inside a preamble or segment");

  ap_stream_ends_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (t1_state_load_r && t1_state_r == SYNC_HUNT) |-> last_out_closed)
  else $error("orm_frm_sync: stream stopped inside a preamble or segment");

  // The end is marked on the clock the state output turns to hunt, which is
  // never a clock with a beat.
  ap_stream_end_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stream_end == (o_sync_state == SYNC_HUNT && state_out_prev_r != SYNC_HUNT))
  else $error("orm_frm_sync: stream end apart from the change to hunt");

  ap_stream_end_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stream_end |-> !o_valid)
  else $error("orm_frm_sync: stream end with a beat");

  ap_good_per_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && prev_valid_r && !prev_tag_r.last) |-> (o_tag.good == prev_tag_r.good))
  else $error("orm_frm_sync: quality changed inside a preamble or segment");
`endif

endmodule
