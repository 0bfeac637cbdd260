// =============================================================================
// orm_tap_track.sv : leaky LMS tracking from pilots and decisions
// =============================================================================

module orm_tap_track
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_meq_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    // start at the acquired swap
    input  logic                             i_start,
    input  orm_tap_set_t                     i_start_taps,
    input  orm_tap_norm_t                    i_start_norm,
    // tracking targets by epoch[0]
    input  orm_trk_tgt_t   [            1:0] i_trk_tgt,
    // configuration banks by epoch[0]
    input  orm_tap_bank_t  [            1:0] i_acq_bank,
    input  orm_trk_bank_t  [            1:0] i_trk_bank,
    input  logic                             i_retrain_req,
    // link C, behind the input register of orm_tap
    input  logic                             i_valid,
    input  orm_tag_t                         i_tag,
    input  orm_drot_vec_t                    i_x,
    input  orm_drot_vec_t                    i_y,
    // regressor window from orm_meq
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
    // decisions from orm_bcjr
    input  logic                             i_dec_valid,
    input  orm_tag_t                         i_dec_tag,
    input  orm_dec_vec_t   [    NUM_DIM-1:0] i_dec,
    // outcome of a segment for the standby set
    output logic                             o_upd_valid,
    output logic                             o_upd_retrain,
    output orm_seg_id_t                      o_upd_id,
    output orm_tap_set_t                     o_upd_taps,
    input  logic                             i_upd_take,
    // retrain outcome decided, and its segment
    output logic                             o_retrain,
    output orm_seg_id_t                      o_retrain_id,
    output logic                             o_ev_diverge,
    output logic                             o_ev_acq_fail
);

  localparam int RGR_WORD_W = NUM_POL * RGR_SMP * $bits(orm_drot_smp_t);

  typedef orm_rgr_win_t [NUM_POL-1:0] rgr_word_t;

  // ===========================================================================
  // Pilot regressor ring
  // ===========================================================================

  logic                         ring_rd_en;
  logic        [RGR_SLOT_W-1:0] ring_rd_addr;
  logic        [RGR_WORD_W-1:0] ring_rd_data;
  orm_seg_id_t                  slot_id_r    [RGR_SLOTS];
  logic        [ RGR_SLOTS-1:0] slot_valid_r;
  logic        [ RGR_SLOTS-1:0] slot_busy_r;
  logic                         active_r;

  orm_ram_1r1w #(
      .WORDS(RGR_SLOTS),
      .WIDTH(RGR_WORD_W)
  ) u_ring (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (ring_rd_en),
      .i_rd_addr(ring_rd_addr),
      .o_rd_data(ring_rd_data),
      .i_wr_en  (i_rgr_valid),
      .i_wr_addr(i_rgr_id[RGR_SLOT_W-1:0]),
      .i_wr_data({i_rgr_y, i_rgr_x})
  );

  always_ff @(posedge i_clk) begin
    if (i_rgr_valid) begin
      slot_id_r[i_rgr_id[RGR_SLOT_W-1:0]] <= i_rgr_id;
    end
  end

  // A slot is valid when its segment entered orm_meq during this tracking
  // period. IDs wrap every 512 segments, so they can't tell that alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      slot_valid_r <= '0;
    end else if (i_rgr_valid) begin
      slot_valid_r[i_rgr_id[RGR_SLOT_W-1:0]] <= active_r;
    end
  end

  // ===========================================================================
  // Report classification and divergence count
  // ===========================================================================

  logic                            held_r;
  logic          [  DIV_RUN_W-1:0] run_r;
  logic          [  DIV_RUN_W-1:0] run_nxt;
  orm_seg_id_t                     rpt_id;
  orm_trk_bank_t                   rpt_bank;
  orm_tap_bank_t                   rpt_acq_bank;
  logic          [ RGR_SLOT_W-1:0] rpt_slot;
  logic                            slot_match;
  logic                            trusted;
  logic                            counted;
  logic                            above;
  logic                            diverge;
  logic                            take_request;
  logic                            retrain;
  logic                            update;
  logic                            ev_diverge_r;
  logic                            retrain_r;
  orm_trk_tgt_t                    rpt_tgt;
  logic          [    CHECK_W-1:0] check_count_r;
  logic          [CHECK_SUM_W-1:0] check_sum_r;
  logic          [CHECK_SUM_W-1:0] check_sum;
  logic                            check_last;
  logic                            check_fail;
  logic                            ev_acq_fail_r;
  logic                            check_passed_r;
  logic                            data_terms;

  assign rpt_id = orm_seg_id(i_rpt_epoch, i_rpt_seg);
  assign rpt_bank = i_trk_bank[i_rpt_epoch[0]];
  assign rpt_acq_bank = i_acq_bank[i_rpt_epoch[0]];
  assign rpt_slot = rpt_id[RGR_SLOT_W-1:0];
  assign slot_match = slot_valid_r[rpt_slot] && slot_id_r[rpt_slot] == rpt_id;
  assign trusted = i_rpt_valid && active_r && slot_match;
  assign counted = trusted && i_rpt_good;
  assign above = i_pilot_mse > rpt_bank.div_mse_thr;
  assign rpt_tgt = i_trk_tgt[i_rpt_epoch[0]];
  assign take_request = trusted && held_r;
  assign diverge = counted && above && rpt_bank.div_run != '0 && run_nxt >= rpt_bank.div_run;
  assign retrain = diverge || take_request || check_fail;

  // acquisition check on the mean pilot MSE of the first counted reports
  assign check_sum = check_sum_r + CHECK_SUM_W'(i_pilot_mse);
  assign check_last = counted && check_count_r == CHECK_W'(ACQ_CHECK - 1);
  assign check_fail = check_last && check_sum > (CHECK_SUM_W'(rpt_acq_bank.acq_mse_thr) << $clog2(
      ACQ_CHECK
  ));
  assign update = counted && !retrain;
  assign data_terms = update && rpt_bank.dd_en && check_passed_r && !i_rpt_slip;

  always_comb begin
    run_nxt = run_r;
    if (counted) begin
      if (!above) begin
        run_nxt = '0;
      end else if (run_r != '1) begin
        run_nxt = run_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r       <= 1'b0;
      held_r         <= 1'b0;
      run_r          <= '0;
      check_count_r  <= '0;
      check_sum_r    <= '0;
      ev_diverge_r   <= 1'b0;
      ev_acq_fail_r  <= 1'b0;
      retrain_r      <= 1'b0;
      check_passed_r <= 1'b0;
    end else begin
      ev_diverge_r  <= diverge;
      ev_acq_fail_r <= check_fail;
      retrain_r     <= retrain;
      if (i_start) begin
        active_r       <= 1'b1;
        held_r         <= 1'b0;
        run_r          <= '0;
        check_count_r  <= '0;
        check_sum_r    <= '0;
        check_passed_r <= 1'b0;
      end else begin
        if (check_last && !check_fail) begin
          check_passed_r <= 1'b1;
        end
        run_r <= run_nxt;
        if (counted && check_count_r != CHECK_W'(ACQ_CHECK)) begin
          check_count_r <= check_count_r + 1'b1;
          check_sum_r   <= check_sum;
        end
        if (retrain) begin
          active_r <= 1'b0;
        end
        if (take_request) begin
          held_r <= 1'b0;
        end else if (i_retrain_req && active_r) begin
          held_r <= 1'b1;
        end
      end
    end
  end

  orm_seg_id_t retrain_id_r;

  always_ff @(posedge i_clk) begin
    if (retrain) begin
      retrain_id_r <= rpt_id;
    end
  end

  assign o_retrain    = retrain_r;
  assign o_retrain_id = retrain_id_r;
  assign o_ev_diverge  = ev_diverge_r;
  assign o_ev_acq_fail = ev_acq_fail_r;

  // ===========================================================================
  // Pilot errors
  // ===========================================================================

  logic         err_valid;
  orm_trk_err_t err;

  orm_tap_err u_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rot_valid(i_rot_valid),
      .i_rot_tag  (i_rot_tag),
      .i_rot_x    (i_rot_x),
      .i_rot_y    (i_rot_y),
      .i_rpt_valid(i_rpt_valid),
      .i_rpt_id   (rpt_id),
      .i_rpt_phase(i_rpt_phase),
      .i_three_tap(rpt_tgt.three_tap),
      .i_taps     (rpt_tgt.c),
      .o_valid    (err_valid),
      .o_err      (err)
  );

  // outcome of each report, aligned with its errors
  logic        side_valid_r  [ERR_LAT];
  logic        side_retrain_r[ERR_LAT];
  logic        side_data_r   [ERR_LAT];
  logic        side_three_r  [ERR_LAT];
  orm_seg_id_t side_id_r     [ERR_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int stage = 0; stage < ERR_LAT; stage++) begin
        side_valid_r[stage] <= 1'b0;
      end
    end else begin
      side_valid_r[0] <= update || retrain;
      for (int stage = 1; stage < ERR_LAT; stage++) begin
        side_valid_r[stage] <= side_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_retrain_r[0] <= retrain;
    side_data_r[0]    <= data_terms;
    side_three_r[0]   <= rpt_tgt.three_tap;
    side_id_r[0]      <= rpt_id;
    for (int stage = 1; stage < ERR_LAT; stage++) begin
      side_retrain_r[stage] <= side_retrain_r[stage-1];
      side_data_r[stage]    <= side_data_r[stage-1];
      side_three_r[stage]   <= side_three_r[stage-1];
      side_id_r[stage]      <= side_id_r[stage-1];
    end
  end

  // ===========================================================================
  // Report queue
  // ===========================================================================

  localparam int QUEUE_PTR_W = $clog2(RPT_QUEUE);
  localparam int QUEUE_COUNT_W = $clog2(RPT_QUEUE + 1);

  orm_trk_entry_t                     queue_r     [RPT_QUEUE];
  logic           [  QUEUE_PTR_W-1:0] wr_ptr_r;
  logic           [  QUEUE_PTR_W-1:0] rd_ptr_r;
  logic           [QUEUE_COUNT_W-1:0] count_r;
  orm_trk_entry_t                     push_entry;
  logic                               push;
  logic                               queue_ready;
  logic                               queue_valid;
  orm_trk_entry_t                     head;
  logic                               pop;

  assign push_entry = '{
          retrain: side_retrain_r[ERR_LAT-1],
          dd: side_data_r[ERR_LAT-1],
          three_tap: side_three_r[ERR_LAT-1],
          id: side_id_r[ERR_LAT-1],
          err: err
      };
  assign queue_ready = count_r != QUEUE_COUNT_W'(RPT_QUEUE);
  assign queue_valid = count_r != '0;
  assign push = side_valid_r[ERR_LAT-1] && queue_ready;
  assign head = queue_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[wr_ptr_r] <= push_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Data positions
  // ===========================================================================

  logic         dec_ended;
  logic         dec_whole;
  logic         dd_rd_en;
  orm_dd_addr_t dd_rd_addr;
  orm_dd_rgr_t  dd_rgr;
  orm_dd_err_t  dd_err;

  orm_tap_dd u_dd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_valid    (i_valid),
      .i_tag      (i_tag),
      .i_x        (i_x),
      .i_y        (i_y),
      .i_rot_valid(i_rot_valid),
      .i_rot_tag  (i_rot_tag),
      .i_rot_x    (i_rot_x),
      .i_rot_y    (i_rot_y),
      .i_rot_phase(i_rot_phase),
      .i_dec_valid(i_dec_valid),
      .i_dec_tag  (i_dec_tag),
      .i_dec      (i_dec),
      .i_trk_tgt  (i_trk_tgt),
      .i_query_id (head.id),
      .o_dec_ended(dec_ended),
      .o_dec_whole(dec_whole),
      .i_rd_en    (dd_rd_en),
      .i_rd_addr  (dd_rd_addr),
      .o_rgr      (dd_rgr),
      .o_err      (dd_err)
  );

  // ===========================================================================
  // Gradient schedule
  // ===========================================================================

  // Each outcome runs its positions on the product array one a clock, the
  // pilot positions first. It holds the array for at least BURST_MIN clocks
  // and runs its positions at the end of that time, so that outcomes leave
  // the array at least BURST_MIN clocks apart, as the accumulator loop needs.
  // A full-size segment lasts POS_MAX clocks, so the next outcome starts on
  // the clock after the last position of this one.
  localparam int BURST_MIN = 4;
  localparam int JOB_W = $clog2(POS_MAX + 1);

  logic                       burst_r;
  logic           [JOB_W-1:0] job_r;
  logic           [JOB_W-1:0] jobs_r;
  logic           [JOB_W-1:0] pilots_r;
  logic           [JOB_W-1:0] burst_len;
  logic           [JOB_W-1:0] job_index;
  logic                       burst_end;
  orm_trk_entry_t             burst_entry_r;
  logic                       burst_data_r;
  logic                       head_data;
  logic                       job_valid;
  logic                       job_data;
  logic                       job_pos;
  orm_dd_j_t                  job_j;

  assign head_data = head.dd && dec_whole && !head.retrain;
  assign burst_len = (jobs_r > JOB_W'(BURST_MIN)) ? jobs_r : JOB_W'(BURST_MIN);
  assign burst_end = burst_r && job_r == burst_len - 1'b1;
  assign pop = queue_valid && (!burst_r || burst_end) && (head.retrain || !head.dd || dec_ended);
  assign job_index = job_r - (burst_len - jobs_r);
  assign job_valid = burst_r && job_r >= burst_len - jobs_r;
  assign job_data = job_index >= pilots_r;

  // pilot position 94 runs only with the 2-tap target
  assign job_pos = (pilots_r == JOB_W'(1)) || job_index[0];
  assign job_j = orm_dd_j_t'(job_index - pilots_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      burst_r <= 1'b0;
    end else if (pop) begin
      burst_r <= 1'b1;
    end else if (burst_end) begin
      burst_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      job_r         <= '0;
      burst_entry_r <= head;
      burst_data_r  <= head_data;
      if (head.retrain) begin
        pilots_r <= JOB_W'(1);
        jobs_r   <= JOB_W'(1);
      end else begin
        pilots_r <= head.three_tap ? JOB_W'(1) : JOB_W'(TRK_POS);
        if (head_data) begin
          jobs_r <= JOB_W'(POS_MAX);
        end else begin
          jobs_r <= head.three_tap ? JOB_W'(1) : JOB_W'(TRK_POS);
        end
      end
    end else if (burst_r) begin
      job_r <= job_r + 1'b1;
    end
  end

  // issue, with the RAM addresses registered
  logic                          issue_valid_r;
  logic                          issue_first_r;
  logic                          issue_last_r;
  logic                          issue_data_r;
  logic                          issue_pos_r;
  logic                          issue_ring_r;
  logic                          issue_dd_r;
  logic         [RGR_SLOT_W-1:0] issue_slot_r;
  orm_dd_addr_t                  issue_addr_r;
  orm_cerr_t    [   NUM_POL-1:0] issue_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      issue_valid_r <= 1'b0;
      issue_ring_r  <= 1'b0;
      issue_dd_r    <= 1'b0;
    end else begin
      issue_valid_r <= job_valid;
      issue_ring_r  <= job_valid && !job_data && !burst_entry_r.retrain;
      issue_dd_r    <= job_valid && job_data;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_first_r <= job_index == '0;
    issue_last_r  <= job_index == jobs_r - 1'b1;
    issue_data_r  <= job_data && !burst_entry_r.retrain;
    issue_pos_r   <= job_pos;
    issue_slot_r  <= burst_entry_r.id[RGR_SLOT_W-1:0];
    issue_addr_r  <= orm_dd_addr(burst_entry_r.id[RGR_SLOT_W-1:0], job_j);
    for (int pol = 0; pol < NUM_POL; pol++) begin
      issue_err_r[pol] <= burst_entry_r.retrain ? '0 : burst_entry_r.err[pol][job_pos];
    end
  end

  assign ring_rd_en   = issue_ring_r;
  assign ring_rd_addr = issue_slot_r;
  assign dd_rd_en     = issue_dd_r;
  assign dd_rd_addr   = issue_addr_r;

  // RAM read, then the operands of the array
  logic                      read_valid_r;
  logic                      read_first_r;
  logic                      read_last_r;
  logic                      read_data_r;
  logic                      read_pos_r;
  orm_cerr_t   [NUM_POL-1:0] read_err_r;
  logic                      op_valid_r;
  logic                      op_first_r;
  logic                      op_last_r;
  logic                      op_data_r;
  orm_cerr_t   [NUM_POL-1:0] op_err_r;
  orm_dd_rgr_t               op_rgr_r;
  rgr_word_t                 ring_word;

  assign ring_word = rgr_word_t'(ring_rd_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_valid_r <= 1'b0;
      op_valid_r   <= 1'b0;
    end else begin
      read_valid_r <= issue_valid_r;
      op_valid_r   <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_first_r <= issue_first_r;
    read_last_r  <= issue_last_r;
    read_data_r  <= issue_data_r;
    read_pos_r   <= issue_pos_r;
    read_err_r   <= issue_err_r;
  end

  // pilot position pos uses window samples 2 pos to 2 pos + 10
  always_ff @(posedge i_clk) begin
    op_first_r <= read_first_r;
    op_last_r  <= read_last_r;
    op_data_r  <= read_data_r;
    if (read_data_r) begin
      op_err_r[POL_X] <= dd_err.x;
      op_err_r[POL_Y] <= dd_err.y;
      op_rgr_r        <= dd_rgr;
    end else begin
      op_err_r <= read_err_r;
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          op_rgr_r[in_pol][tap] <= ring_word[in_pol][2*int'(read_pos_r)+FIR_TAPS-1-tap];
        end
      end
    end
  end

  // ===========================================================================
  // Product array and accumulators
  // ===========================================================================

  logic          grad_valid;
  orm_grad_set_t grad_pilot;
  orm_grad_set_t grad_data;

  orm_tap_grad u_grad (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_valid     (op_valid_r),
      .i_first     (op_first_r),
      .i_last      (op_last_r),
      .i_data      (op_data_r),
      .i_err       (op_err_r),
      .i_rgr       (op_rgr_r),
      .o_valid     (grad_valid),
      .o_grad_pilot(grad_pilot),
      .o_grad_data (grad_data)
  );

  // outcome of the burst, held until its gradients are complete
  localparam int SIDE_DELAY = 6;

  logic        out_retrain_r[SIDE_DELAY];
  logic        out_data_r   [SIDE_DELAY];
  orm_seg_id_t out_id_r     [SIDE_DELAY];

  always_ff @(posedge i_clk) begin
    out_retrain_r[0] <= burst_entry_r.retrain;
    out_data_r[0]    <= burst_data_r;
    out_id_r[0]      <= burst_entry_r.id;
    for (int stage = 1; stage < SIDE_DELAY; stage++) begin
      out_retrain_r[stage] <= out_retrain_r[stage-1];
      out_data_r[stage]    <= out_data_r[stage-1];
      out_id_r[stage]      <= out_id_r[stage-1];
    end
  end

  orm_tap_acc u_acc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_start      (i_start),
      .i_start_taps (i_start_taps),
      .i_start_norm (i_start_norm),
      .i_trk_bank   (i_trk_bank),
      .i_valid      (grad_valid),
      .i_retrain    (out_retrain_r[SIDE_DELAY-1]),
      .i_data       (out_data_r[SIDE_DELAY-1]),
      .i_id         (out_id_r[SIDE_DELAY-1]),
      .i_grad_pilot (grad_pilot),
      .i_grad_data  (grad_data),
      .o_upd_valid  (o_upd_valid),
      .o_upd_retrain(o_upd_retrain),
      .o_upd_id     (o_upd_id),
      .o_upd_taps   (o_upd_taps),
      .i_upd_take   (i_upd_take)
  );

  // ===========================================================================
  // Slot ownership
  // ===========================================================================

  // A slot belongs to its outcome from the report until its gradients are read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_busy_r <= '0;
    end else begin
      if (pop && !head.retrain) begin
        slot_busy_r[head.id[RGR_SLOT_W-1:0]] <= 1'b0;
      end
      if (push && !push_entry.retrain) begin
        slot_busy_r[push_entry.id[RGR_SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  // each bank view reads only its own fields
  logic unused_fields;
  assign unused_fields = ^{
          rpt_bank.mu_trk_log2,
          rpt_bank.leak_log2,
          rpt_bank.mu_dd_log2,
          rpt_acq_bank.mu_acq_log2,
          rpt_acq_bank.acq_max_pass,
          rpt_acq_bank.train_three_tap,
          rpt_acq_bank.train_h,
          rpt_acq_bank.tgt_ls_mode,
          rpt_acq_bank.tgt_three_tap,
          rpt_acq_bank.tgt_h,
          burst_entry_r.dd,
          burst_entry_r.three_tap
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [RGR_SLOT_W-1:0] in_slot;

  assign in_slot = RGR_SLOT_W'(orm_seg_id(i_tag.epoch, i_tag.seg));

  ap_errors_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    side_valid_r[ERR_LAT-1] |-> err_valid)
  else $error("orm_tap_track: outcome without its pilot errors");

  ap_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    side_valid_r[ERR_LAT-1] |-> queue_ready)
  else $error("orm_tap_track: report queue full, an outcome was lost");

  ap_slot_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_rgr_valid |-> !slot_busy_r[i_rgr_id[RGR_SLOT_W-1:0]])
  else $error("orm_tap_track: pilot regressor slot rewritten before its gradient");

  ap_data_slot_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid && i_tag.first && !i_tag.pre |-> !slot_busy_r[in_slot])
  else $error("orm_tap_track: data regressor slot rewritten before its gradient");

  ap_slot_still_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pop && !head.retrain |-> slot_valid_r[head.id[RGR_SLOT_W-1:0]] && slot_id_r[head.id[RGR_SLOT_W-1:0]] == head.id)
  else $error("orm_tap_track: regressor of a queued outcome was lost");

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !burst_r && !queue_valid && !active_r)
  else $error("orm_tap_track: tracking started with outcomes in flight");
`endif

endmodule
