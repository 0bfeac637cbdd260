// =============================================================================
// orm_tap.sv : preamble capture and data-aided tap acquisition
// =============================================================================

module orm_tap
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_meq_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  orm_cfg_t                    i_cfg,
    // link C
    input  logic                        i_valid,
    input  orm_tag_t                    i_tag,
    input  orm_drot_vec_t               i_x,
    input  orm_drot_vec_t               i_y,
    input  logic                        i_stream_end,
    // from orm_cfo
    input  logic                        i_coarse_valid,
    input  orm_freq_t                   i_coarse_df,
    input  logic          [EPOCH_W-1:0] i_coarse_epoch,
    // to and from orm_meq
    output logic                        o_sb_wr,
    output orm_tap_set_t                o_sb_taps,
    output logic                        o_swap_req,
    output orm_seg_id_t                 o_swap_id,
    output logic                        o_swap_good,
    input  logic                        i_swap_ack,
    // to orm_cfo, orm_frm and orm_mon
    output logic                        o_coarse_req,
    output logic                        o_retrain,
    output logic                        o_ev_acq_done,
    output logic                        o_ev_acq_fail,
    output logic          [  MSE_W-1:0] o_mse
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

  orm_tap_bank_t               bank_r       [2];
  orm_tap_bank_t               cfg_bank;
  logic                        stream_on_r;
  logic          [EPOCH_W-1:0] last_epoch_r;

  assign cfg_bank = '{
          mu_acq_log2: i_cfg.mu_acq_log2,
          acq_max_pass: i_cfg.acq_max_pass,
          acq_mse_thr: i_cfg.acq_mse_thr,
          train_three_tap: i_cfg.train_three_tap,
          train_h: i_cfg.train_h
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

  // Between streams the chain is empty, and both banks follow the committed set.
  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      last_epoch_r <= in_tag_r.epoch;
      if (!stream_on_r || in_tag_r.epoch != last_epoch_r) begin
        bank_r[in_tag_r.epoch[0]] <= cfg_bank;
      end
    end else if (!stream_on_r) begin
      bank_r[0] <= cfg_bank;
      bank_r[1] <= cfg_bank;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  orm_tap_state_e                 state_r;
  orm_tap_outcome_e               outcome_r;
  orm_tap_outcome_e               req_outcome_r;
  logic                           write_pending_r;
  logic                           req_r;
  orm_seg_id_t                    req_id_r;
  logic             [ PASS_W-1:0] pass_r;
  logic             [EPOCH_W-1:0] acq_epoch_r;
  orm_freq_t                      df_r;
  orm_tap_set_t                   working_r;
  logic                           retrain_r;
  logic                           coarse_req_r;
  logic                           ev_done_r;
  logic                           ev_fail_r;
  logic             [  MSE_W-1:0] mse_r;
  orm_tap_bank_t                  acq_bank;
  logic             [ PASS_W-1:0] pass_max;
  logic                           pass_start;
  logic                           pass_done;
  logic                           pass_busy;
  logic             [  MSE_W-1:0] pass_mse;
  orm_tap_set_t                   pass_taps;
  logic                           capture_ok;
  logic                           write_now;
  orm_seg_id_t                    slot_id;

  assign acq_bank  = bank_r[acq_epoch_r[0]];
  assign pass_max  = (acq_bank.acq_max_pass == '0) ? PASS_W'(1) : acq_bank.acq_max_pass;
  assign write_now = write_pending_r && !req_r;
  assign slot_id   = {acq_epoch_r, SEG_IDX_W'(ACQ_FIRST_SLOT + (int'(pass_r) - 1) * ACQ_SLOT_STEP)};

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

  assign capture_wr = (state_r == TAP_WAIT) && in_valid_r && in_tag_r.pre;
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
    if (!i_rst_n) begin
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
  // LMS pass
  // ===========================================================================

  orm_tap_pass u_pass (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (in_end_r),
      .i_start      (pass_start),
      .i_df         (df_r),
      .i_taps       (working_r),
      .i_bank       (acq_bank),
      .o_cap_rd_en  (capture_rd_en),
      .o_cap_rd_addr(capture_rd_addr),
      .i_cap_rd_data(capture_rd_data),
      .o_busy       (pass_busy),
      .o_done       (pass_done),
      .o_mse        (pass_mse),
      .o_taps       (pass_taps)
  );

  // ===========================================================================
  // Acquisition control
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= TAP_WAIT;
      outcome_r       <= OUT_NONE;
      req_outcome_r   <= OUT_NONE;
      write_pending_r <= 1'b0;
      req_r           <= 1'b0;
      pass_r          <= '0;
      pass_start      <= 1'b0;
      working_r       <= orm_tap_init();
      retrain_r       <= 1'b0;
      coarse_req_r    <= 1'b0;
      ev_done_r       <= 1'b0;
      ev_fail_r       <= 1'b0;
    end else if (in_end_r) begin
      state_r         <= TAP_WAIT;
      write_pending_r <= 1'b0;
      req_r           <= 1'b0;
      pass_start      <= 1'b0;
      retrain_r       <= 1'b0;
      coarse_req_r    <= 1'b0;
      ev_done_r       <= 1'b0;
      ev_fail_r       <= 1'b0;
    end else begin
      pass_start   <= 1'b0;
      coarse_req_r <= 1'b0;
      ev_done_r    <= 1'b0;
      ev_fail_r    <= 1'b0;

      // coarse estimate starts an acquisition on its own capture
      if (state_r == TAP_WAIT && i_coarse_valid) begin
        if (capture_ok) begin
          state_r    <= TAP_RUN;
          pass_r     <= PASS_W'(1);
          working_r  <= orm_tap_init();
          pass_start <= 1'b1;
        end else begin
          coarse_req_r <= 1'b1;
        end
      end

      // outcome of a pass
      if (state_r == TAP_RUN && pass_done) begin
        write_pending_r <= 1'b1;
        if (pass_mse < acq_bank.acq_mse_thr) begin
          outcome_r <= OUT_ACQUIRED;
        end else if (pass_r >= pass_max) begin
          outcome_r    <= OUT_FAILED;
          retrain_r    <= 1'b1;
          coarse_req_r <= 1'b1;
          ev_fail_r    <= 1'b1;
        end else begin
          outcome_r <= OUT_CONTINUE;
          working_r <= pass_taps;
        end
      end

      // standby write, then the request for the pass's segment
      if (write_now) begin
        write_pending_r <= 1'b0;
        req_r           <= 1'b1;
        req_id_r        <= slot_id;
        req_outcome_r   <= outcome_r;
        if (outcome_r == OUT_CONTINUE) begin
          pass_r     <= pass_r + 1'b1;
          pass_start <= 1'b1;
        end
      end

      if (req_r && i_swap_ack) begin
        req_r <= 1'b0;
        if (req_outcome_r == OUT_ACQUIRED) begin
          state_r   <= TAP_TRACK;
          retrain_r <= 1'b0;
          ev_done_r <= 1'b1;
        end else if (req_outcome_r == OUT_FAILED) begin
          state_r <= TAP_WAIT;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == TAP_WAIT && i_coarse_valid) begin
      acq_epoch_r <= i_coarse_epoch;
      df_r        <= i_coarse_df;
    end
    if (state_r == TAP_RUN && pass_done) begin
      mse_r <= pass_mse;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_sb_wr       = write_now;
  assign o_sb_taps     = (outcome_r == OUT_FAILED) ? orm_tap_init() : working_r;
  assign o_swap_req    = req_r;
  assign o_swap_id     = req_id_r;
  assign o_swap_good   = (req_outcome_r == OUT_ACQUIRED);
  assign o_coarse_req  = coarse_req_r;
  assign o_retrain     = retrain_r;
  assign o_ev_acq_done = ev_done_r;
  assign o_ev_acq_fail = ev_fail_r;
  assign o_mse         = mse_r;

  // Only the acquisition fields of the set and a few tag fields are read.
  logic unused_fields;
  assign unused_fields = ^{i_cfg, in_tag_r};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sb_wr |-> !req_r)
  else $error("orm_tap: standby written with a request outstanding");

  ap_request_until_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_r && !i_swap_ack && !in_end_r |=> req_r && $stable(
      req_id_r
  ))
  else $error("orm_tap: request changed before its acknowledge");

  ap_done_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_done |-> state_r == TAP_RUN)
  else $error("orm_tap: pass result outside an acquisition");

  ap_pass_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start |-> !pass_busy)
  else $error("orm_tap: pass started while the last one runs");

  // a pass result must be written before the segment of its slot reaches orm_meq
  ap_slot_in_superframe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_now |-> int'(slot_id[SEG_IDX_W-1:0]) < SEG_PER_SF)
  else $error("orm_tap: acquisition slot outside the superframe");

  ap_slot_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_now && in_valid_r && in_tag_r.first && !in_tag_r.pre |->
      orm_seg_before(
      orm_seg_id(in_tag_r.epoch, in_tag_r.seg), slot_id
  ))
  else $error("orm_tap: pass result later than its segment");
`endif

endmodule
