// =============================================================================
// orm_cpr.sv : carrier phase recovery with segment delay ring
// =============================================================================

module orm_cpr
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  orm_cfg_t                         i_cfg,
    input  logic                             i_valid,
    input  orm_tag_t                         i_tag,
    input  orm_sym_vec_t                     i_x,
    input  orm_sym_vec_t                     i_y,
    input  logic                             i_stream_end,
    input  orm_tgt_set_t   [            1:0] i_tgt_bank,
    output logic                             o_valid,
    output orm_tag_t                         o_tag,
    output orm_sym_vec_t                     o_x,
    output orm_sym_vec_t                     o_y,
    output orm_phase_vec_t                   o_phase,
    output logic                             o_rpt_valid,
    output logic           [  SEG_IDX_W-1:0] o_rpt_seg,
    output logic           [    EPOCH_W-1:0] o_rpt_epoch,
    output logic                             o_rpt_good,
    output logic                             o_drift_valid,
    output logic signed    [    PHASE_W-1:0] o_drift,
    output logic           [  SEG_IDX_W-1:0] o_drift_seg,
    output logic           [    EPOCH_W-1:0] o_drift_epoch,
    output logic                             o_drift_good,
    output logic                             o_slip,
    output logic                             o_pilot_valid,
    output logic                             o_pilot_fail,
    output logic           [      MSE_W-1:0] o_pilot_mse,
    output orm_phase_t     [            1:0] o_rpt_phase,
    output logic           [PILOT_ERR_W-1:0] o_pilot_err,
    output logic                             o_track_valid,
    output logic signed    [    PHASE_W-1:0] o_track_err,
    output orm_cpr_nrg_t   [    NUM_POL-1:0] o_err_energy,
    output orm_cpr_nrg_t   [    NUM_POL-1:0] o_ref_energy,
    output logic                             o_pre_valid,
    output orm_cpr_nrg_t   [    NUM_POL-1:0] o_pre_err_energy,
    output orm_cpr_nrg_t   [    NUM_POL-1:0] o_pre_ref_energy
);

  typedef logic [RING_ADDR_W-1:0] addr_t;

  // only the carrier recovery fields of the configuration are read here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  function automatic addr_t next_addr(input addr_t addr);
    return (addr == addr_t'(RING_WORDS - 1)) ? '0 : addr + addr_t'(1);
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic         in_valid_r;
  logic         in_end_r;
  orm_tag_t     in_tag_r;
  orm_sym_vec_t in_x_r;
  orm_sym_vec_t in_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_end_r   <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_end_r   <= i_stream_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_tag_r <= i_tag;
      in_x_r   <= i_x;
      in_y_r   <= i_y;
    end
  end

  // ===========================================================================
  // Streams and drain
  // ===========================================================================

  logic                        have_prev_r;
  orm_cpr_pos_t                prev_pos_r;
  logic                        prev_last_r;
  logic          [EPOCH_W-1:0] prev_epoch_r;
  logic                        ended_r;
  logic                        drain_r;
  logic          [ IDLE_W-1:0] idle_r;
  logic                        pending_r;
  addr_t                       last_live_r;
  logic                        orphan_r;

  orm_cpr_pos_t                next_pos;
  logic                        continues;
  logic                        start;
  logic                        orphan;
  logic                        virtual_beat;
  logic                        write;
  logic                        read;
  logic                        drain_start;
  logic                        drain_done;
  logic                        drain_stop;
  logic                        end_event;
  orm_tag_t                    virtual_tag;
  orm_cpr_word_t               word;

  addr_t                       wr_ptr_r;
  addr_t                       rd_ptr_r;
  logic          [  OCC_W-1:0] occ_r;

  assign next_pos = orm_cpr_next_pos(prev_pos_r, prev_last_r);

  assign continues = have_prev_r && !ended_r && !orphan_r && (in_tag_r.pre == next_pos.pre) &&
      (in_tag_r.beat == next_pos.beat) && (in_tag_r.seg == next_pos.seg);

  // A stream starts only on the first beat of a unit. The rest of a unit that
  // resumes after an idle end belongs to no stream and only passes through.
  assign start = in_valid_r && !continues && in_tag_r.first;
  assign orphan = in_valid_r && !continues && !in_tag_r.first;

  assign virtual_beat = !in_valid_r && drain_r;
  assign write = in_valid_r || virtual_beat;
  assign read = write && (occ_r == OCC_W'(DELAY));

  // the framer's end mark and a long idle gap both end the stream
  assign drain_start = !in_valid_r && !drain_r && !ended_r && !orphan_r && pending_r &&
      (in_end_r || idle_r == IDLE_W'(IDLE_END));
  assign drain_done = read && pending_r && (rd_ptr_r == last_live_r) && !in_valid_r;
  assign drain_stop = orphan && drain_r;
  assign end_event = drain_start || (start && pending_r && !ended_r);

  always_comb begin
    virtual_tag       = '0;
    virtual_tag.pre   = next_pos.pre;
    virtual_tag.beat  = next_pos.beat;
    virtual_tag.seg   = next_pos.seg;
    virtual_tag.first = (next_pos.beat == '0);
    virtual_tag.last  = orm_cpr_last_beat(next_pos.pre, next_pos.beat);
    virtual_tag.epoch = prev_epoch_r;
  end

  always_comb begin
    word.live   = in_valid_r;
    word.start  = start;
    word.orphan = orphan;
    word.tag    = in_valid_r ? in_tag_r : virtual_tag;
    word.x      = in_valid_r ? in_x_r : '0;
    word.y      = in_valid_r ? in_y_r : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_prev_r <= 1'b0;
      orphan_r    <= 1'b0;
      ended_r     <= 1'b0;
      drain_r     <= 1'b0;
      idle_r      <= '0;
      pending_r   <= 1'b0;
      last_live_r <= '0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      occ_r       <= '0;
    end else begin
      if (write) begin
        have_prev_r <= 1'b1;
        orphan_r    <= word.orphan;
        wr_ptr_r    <= next_addr(wr_ptr_r);
      end
      if (read) begin
        rd_ptr_r <= next_addr(rd_ptr_r);
      end
      occ_r <= occ_r + OCC_W'(write && !read) - OCC_W'(read && !write);

      if (in_valid_r) begin
        idle_r <= '0;
      end else if (idle_r != IDLE_W'(IDLE_END)) begin
        idle_r <= idle_r + IDLE_W'(1);
      end

      if (in_valid_r) begin
        ended_r <= 1'b0;
      end else if (drain_start) begin
        ended_r <= 1'b1;
      end

      if (in_valid_r || drain_done) begin
        drain_r <= 1'b0;
      end else if (drain_start) begin
        drain_r <= 1'b1;
      end

      if (in_valid_r) begin
        pending_r   <= 1'b1;
        last_live_r <= wr_ptr_r;
      end else if (read && rd_ptr_r == last_live_r) begin
        pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      prev_pos_r   <= '{pre: word.tag.pre, beat: word.tag.beat, seg: word.tag.seg};
      prev_last_r  <= word.tag.last;
      prev_epoch_r <= word.tag.epoch;
    end
  end

  // ===========================================================================
  // Flushed units
  // ===========================================================================

  // A unit whose first beat is read after its stream ended leaves invalid.
  // end_ptr_r is the first ring word written after the latest stream end.
  logic  end_valid_r;
  addr_t end_ptr_r;
  logic  flushed;

  assign flushed = end_event || (end_valid_r && rd_ptr_r != end_ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
      end_ptr_r   <= '0;
    end else if (end_event) begin
      end_valid_r <= 1'b1;
      end_ptr_r   <= wr_ptr_r;
    end else if (read && rd_ptr_r == end_ptr_r) begin
      end_valid_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Settings banks
  // ===========================================================================

  orm_cpr_set_t [1:0] set_r;
  orm_cpr_set_t       cfg_set;
  logic               load_set;

  assign cfg_set = '{
          span: i_cfg.cpr_span,
          weight: i_cfg.cpr_weight,
          mid_weight: i_cfg.cpr_mid_weight,
          outlier_thr: i_cfg.cpr_outlier_thr,
          energy_thr: i_cfg.cpr_energy_thr,
          pilot_thr: i_cfg.pilot_err_thr,
          phase_thr: i_cfg.pilot_phase_thr
      };

  assign load_set = in_valid_r && !orphan &&
      (start || (in_tag_r.pre && in_tag_r.first) || (in_tag_r.epoch != prev_epoch_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r[0] <= cfg_set;
      set_r[1] <= cfg_set;
    end else if (load_set) begin
      set_r[in_tag_r.epoch[0]] <= cfg_set;
    end
  end

  // ===========================================================================
  // Ring
  // ===========================================================================

  orm_cpr_word_t rd_word;
  logic          rd_valid_r;
  logic          rd_flushed_r;

  orm_ram_1r1w #(
      .WORDS(RING_WORDS),
      .WIDTH(WORD_W)
  ) u_ring (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_word),
      .i_wr_en  (write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      rd_flushed_r <= flushed;
    end
  end

  // ===========================================================================
  // Boundary phase estimate
  // ===========================================================================

  logic                        corr_valid;
  logic signed  [  CORR_W-1:0] corr_cr;
  logic signed  [  CORR_W-1:0] corr_ci;
  logic         [ENERGY_W-1:0] corr_energy;
  logic signed  [   MID_W-1:0] corr_mr;
  logic signed  [   MID_W-1:0] corr_mi;
  orm_cpr_bnd_t                corr_bnd;

  orm_cpr_corr u_corr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (write && !word.orphan),
      .i_live    (word.live),
      .i_start   (word.start),
      .i_stop    (drain_stop),
      .i_tag     (word.tag),
      .i_x       (word.x),
      .i_y       (word.y),
      .i_tgt_bank(i_tgt_bank),
      .o_valid   (corr_valid),
      .o_cr      (corr_cr),
      .o_ci      (corr_ci),
      .o_energy  (corr_energy),
      .o_mr      (corr_mr),
      .o_mi      (corr_mi),
      .o_bnd     (corr_bnd)
  );

  logic         raw_valid;
  orm_phase_t   raw_phase;
  orm_phase_t   raw_check;
  logic         raw_present;
  orm_cpr_bnd_t raw_bnd;

  orm_cpr_raw u_raw (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_set    (set_r),
      .i_valid  (corr_valid),
      .i_cr     (corr_cr),
      .i_ci     (corr_ci),
      .i_energy (corr_energy),
      .i_mr     (corr_mr),
      .i_mi     (corr_mi),
      .i_bnd    (corr_bnd),
      .o_valid  (raw_valid),
      .o_phase  (raw_phase),
      .o_check  (raw_check),
      .o_present(raw_present),
      .o_bnd    (raw_bnd)
  );

  logic         smooth_valid;
  orm_cpr_rec_t smooth_rec;

  orm_cpr_smooth u_smooth (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_set    (set_r),
      .i_valid  (raw_valid),
      .i_phase  (raw_phase),
      .i_check  (raw_check),
      .i_present(raw_present),
      .i_bnd    (raw_bnd),
      .o_valid  (smooth_valid),
      .o_rec    (smooth_rec)
  );

  // ===========================================================================
  // Boundary phase queue
  // ===========================================================================

  localparam int QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);

  orm_cpr_rec_t                    queue_r       [QUEUE_DEPTH];
  logic         [QUEUE_ADDR_W-1:0] queue_head_r;
  logic         [QUEUE_ADDR_W-1:0] queue_tail_r;
  logic         [  QUEUE_ADDR_W:0] queue_count_r;
  logic                            queue_pop;

  always_ff @(posedge i_clk) begin
    if (smooth_valid) begin
      queue_r[queue_tail_r] <= smooth_rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (smooth_valid) begin
        queue_tail_r <= queue_tail_r + QUEUE_ADDR_W'(1);
      end
      if (queue_pop) begin
        queue_head_r <= queue_head_r + QUEUE_ADDR_W'(1);
      end
      queue_count_r <= queue_count_r + (QUEUE_ADDR_W + 1)'(smooth_valid) -
          (QUEUE_ADDR_W + 1)'(queue_pop);
    end
  end

  // ===========================================================================
  // Interpolation and rotation
  // ===========================================================================

  logic                            interp_valid;
  orm_tag_t                        interp_tag;
  orm_sym_vec_t                    interp_x;
  orm_sym_vec_t                    interp_y;
  orm_phase_t    [SYM_PER_CLK-1:0] interp_phase;
  orm_cpr_unit_t                   interp_unit;

  orm_cpr_interp u_interp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (rd_valid_r),
      .i_word       (rd_word),
      .i_flushed    (rd_flushed_r),
      .i_rec_valid  (queue_count_r != '0),
      .i_rec        (queue_r[queue_head_r]),
      .o_pop        (queue_pop),
      .o_valid      (interp_valid),
      .o_tag        (interp_tag),
      .o_x          (interp_x),
      .o_y          (interp_y),
      .o_phase      (interp_phase),
      .o_unit       (interp_unit),
      .o_drift_valid(o_drift_valid),
      .o_drift      (o_drift),
      .o_drift_seg  (o_drift_seg),
      .o_drift_epoch(o_drift_epoch),
      .o_drift_good (o_drift_good)
  );

  orm_phase_t    [1:0] rot_pilot_phase;
  orm_cpr_unit_t       rot_unit;

  orm_cpr_rotate u_rotate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (interp_valid),
      .i_tag        (interp_tag),
      .i_x          (interp_x),
      .i_y          (interp_y),
      .i_phase      (interp_phase),
      .i_unit       (interp_unit),
      .o_valid      (o_valid),
      .o_tag        (o_tag),
      .o_x          (o_x),
      .o_y          (o_y),
      .o_phase      (o_phase),
      .o_pilot_phase(rot_pilot_phase),
      .o_unit       (rot_unit)
  );

  // ===========================================================================
  // Pilot check, reports and monitor energies
  // ===========================================================================

  orm_cpr_pilot u_pilot (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_set        (set_r),
      .i_tgt_bank   (i_tgt_bank),
      .i_valid      (o_valid),
      .i_tag        (o_tag),
      .i_x          (o_x),
      .i_y          (o_y),
      .i_pilot_phase(rot_pilot_phase),
      .i_unit       (rot_unit),
      .o_rpt_valid  (o_rpt_valid),
      .o_rpt_seg    (o_rpt_seg),
      .o_rpt_epoch  (o_rpt_epoch),
      .o_rpt_good   (o_rpt_good),
      .o_slip       (o_slip),
      .o_pilot_valid(o_pilot_valid),
      .o_pilot_fail (o_pilot_fail),
      .o_pilot_mse  (o_pilot_mse),
      .o_rpt_phase  (o_rpt_phase),
      .o_track_valid(o_track_valid),
      .o_track_err  (o_track_err)
  );

  orm_cpr_nrg u_nrg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tgt_bank      (i_tgt_bank),
      .i_valid         (o_valid),
      .i_tag           (o_tag),
      .i_x             (o_x),
      .i_y             (o_y),
      .o_pilot_err     (o_pilot_err),
      .o_err_energy    (o_err_energy),
      .o_ref_energy    (o_ref_energy),
      .o_pre_valid     (o_pre_valid),
      .o_pre_err_energy(o_pre_err_energy),
      .o_pre_ref_energy(o_pre_ref_energy)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // every ring word is read exactly once before it is written again
  logic [RING_WORDS-1:0] unread_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unread_r <= '0;
    end else begin
      if (read) begin
        unread_r[rd_ptr_r] <= 1'b0;
      end
      if (write) begin
        unread_r[wr_ptr_r] <= 1'b1;
      end
    end
  end

  ap_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> !unread_r[wr_ptr_r] || (read && rd_ptr_r == wr_ptr_r))
  else $error("orm_cpr: ring word overwritten before it was read");

  ap_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |-> unread_r[rd_ptr_r])
  else $error("orm_cpr: ring word read twice or never written");

  ap_end_without_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_end_r |-> !in_valid_r)
  else $error("orm_cpr: beat on the clock of the end mark");

  ap_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= OCC_W'(DELAY))
  else $error("orm_cpr: ring holds more than the delay");

  ap_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_count_r < (QUEUE_ADDR_W + 1)'(QUEUE_DEPTH) || !smooth_valid || queue_pop)
  else $error("orm_cpr: boundary phase queue overflow");

  // Output beats of a unit follow each other in tag order. The first beat
  // after a reset has no predecessor, and may be an orphan.
  logic         out_prev_valid_r;
  orm_cpr_pos_t out_prev_r;
  logic         out_prev_last_r;
  orm_cpr_pos_t out_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_prev_valid_r <= 1'b0;
    end else if (o_valid) begin
      out_prev_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_valid) begin
      out_prev_r      <= '{pre: o_tag.pre, beat: o_tag.beat, seg: o_tag.seg};
      out_prev_last_r <= o_tag.last;
    end
  end

  assign out_next = orm_cpr_next_pos(out_prev_r, out_prev_last_r);

  ap_out_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_tag.first && out_prev_valid_r |->
        o_tag.pre == out_next.pre && o_tag.beat == out_next.beat && o_tag.seg == out_next.seg)
  else $error("orm_cpr: output beat out of tag order");

  ap_out_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_tag.first == (o_tag.beat == '0))
  else $error("orm_cpr: first flag and beat index disagree");
`endif

endmodule
