// =============================================================================
// orm_tap_track.sv : pilot-aided leaky LMS tracking and divergence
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
    input  logic                             i_rpt_valid,
    input  logic           [  SEG_IDX_W-1:0] i_rpt_seg,
    input  logic           [    EPOCH_W-1:0] i_rpt_epoch,
    input  logic                             i_rpt_good,
    input  orm_trk_phase_t                   i_rpt_phase,
    input  logic           [PILOT_MSE_W-1:0] i_pilot_mse,
    // outcome of a segment for the standby set
    output logic                             o_upd_valid,
    output logic                             o_upd_retrain,
    output orm_seg_id_t                      o_upd_id,
    output orm_tap_set_t                     o_upd_taps,
    input  logic                             i_upd_take,
    input  logic                             i_applied,
    input  orm_seg_id_t                      i_applied_id,
    // retrain outcome decided, and its segment
    output logic                             o_retrain,
    output orm_seg_id_t                      o_retrain_id,
    output logic                             o_ev_diverge,
    output logic                             o_ev_acq_fail
);

  localparam int RGR_WORD_W = NUM_POL * RGR_SMP * $bits(orm_drot_smp_t);
  localparam int PROD_W = ERR_W + DROT_W;
  localparam int QUEUE_COUNT_W = $clog2(TRK_QUEUE + 1);

  typedef orm_rgr_win_t [NUM_POL-1:0] rgr_word_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  // A step beyond STEP_W bits saturates the accumulator either way, so it is
  // clamped before the accumulator add to keep that add short.
  localparam int STEP_W = ACC_W + 2;
  localparam int ROUND_W = ACC_W + 1;
  localparam int OUT_ROUND_W = ROUND_W - ACC_SHIFT;

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic signed [OUT_ROUND_W-1:0] out_round_t;

  // ===========================================================================
  // Regressor ring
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
      active_r      <= 1'b0;
      held_r        <= 1'b0;
      run_r         <= '0;
      check_count_r <= '0;
      check_sum_r   <= '0;
      ev_diverge_r  <= 1'b0;
      ev_acq_fail_r <= 1'b0;
      retrain_r     <= 1'b0;
    end else begin
      ev_diverge_r  <= diverge;
      ev_acq_fail_r <= check_fail;
      retrain_r     <= retrain;
      if (i_start) begin
        active_r      <= 1'b1;
        held_r        <= 1'b0;
        run_r         <= '0;
        check_count_r <= '0;
        check_sum_r   <= '0;
      end else begin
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
    side_id_r[0]      <= rpt_id;
    for (int stage = 1; stage < ERR_LAT; stage++) begin
      side_retrain_r[stage] <= side_retrain_r[stage-1];
      side_id_r[stage]      <= side_id_r[stage-1];
    end
  end

  // ===========================================================================
  // Update queue
  // ===========================================================================

  localparam int QUEUE_PTR_W = $clog2(TRK_QUEUE);

  orm_trk_entry_t                     queue_r     [TRK_QUEUE];
  logic           [  QUEUE_PTR_W-1:0] wr_ptr_r;
  logic           [  QUEUE_PTR_W-1:0] rd_ptr_r;
  logic           [QUEUE_COUNT_W-1:0] count_r;
  orm_trk_entry_t                     push_entry;
  logic                               push;
  logic                               queue_ready;
  logic                               queue_valid;
  orm_trk_entry_t                     head;
  logic                               pop;

  assign push_entry  = '{retrain: side_retrain_r[ERR_LAT-1], id: side_id_r[ERR_LAT-1], err: err};
  assign queue_ready = count_r != QUEUE_COUNT_W'(TRK_QUEUE);
  assign queue_valid = count_r != '0;
  assign push        = side_valid_r[ERR_LAT-1] && queue_ready;
  assign head        = queue_r[rd_ptr_r];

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
  // Update pipeline
  // ===========================================================================

  // One outcome is in flight from the queue to the output register, which
  // holds it until the control writes it to the standby set.
  localparam int STAGES = 6;

  logic           [STAGES-1:0] stage_valid_r;
  orm_trk_entry_t              stage_entry_r [STAGES];
  logic                        out_valid_r;
  logic                        busy;

  assign busy         = |stage_valid_r || out_valid_r;
  assign pop          = queue_valid && !busy;
  assign ring_rd_en   = pop && !head.retrain;
  assign ring_rd_addr = head.id[RGR_SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], pop};
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      stage_entry_r[0] <= head;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_entry_r[stage] <= stage_entry_r[stage-1];
    end
  end

  // stage 1: gradient products, regressor index 2 pos + 10 - k
  rgr_word_t rgr_word;
  prod_t     rr_r     [NUM_POL][NUM_POL][FIR_TAPS][TRK_POS];
  prod_t     ii_r     [NUM_POL][NUM_POL][FIR_TAPS][TRK_POS];
  prod_t     ir_r     [NUM_POL][NUM_POL][FIR_TAPS][TRK_POS];
  prod_t     ri_r     [NUM_POL][NUM_POL][FIR_TAPS][TRK_POS];

  assign rgr_word = rgr_word_t'(ring_rd_data);

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          for (int pos = 0; pos < TRK_POS; pos++) begin
            orm_drot_smp_t x;
            orm_cerr_t     e;
            x = rgr_word[in_pol][2*pos+FIR_TAPS-1-tap];
            e = stage_entry_r[0].err[pol][pos];
            rr_r[pol][in_pol][tap][pos] <= PROD_W'(e.re) * PROD_W'(x.re);
            ii_r[pol][in_pol][tap][pos] <= PROD_W'(e.im) * PROD_W'(x.im);
            ir_r[pol][in_pol][tap][pos] <= PROD_W'(e.im) * PROD_W'(x.re);
            ri_r[pol][in_pol][tap][pos] <= PROD_W'(e.re) * PROD_W'(x.im);
          end
        end
      end
    end
  end

  // stage 2: gradient
  orm_grad_set_t grad_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          orm_grad_t sum_re;
          orm_grad_t sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int pos = 0; pos < TRK_POS; pos++) begin
            sum_re = sum_re + GRAD_W'(rr_r[pol][in_pol][tap][pos]) +
                GRAD_W'(ii_r[pol][in_pol][tap][pos]);
            sum_im = sum_im + GRAD_W'(ir_r[pol][in_pol][tap][pos]) -
                GRAD_W'(ri_r[pol][in_pol][tap][pos]);
          end
          grad_r[pol][in_pol][tap].re <= sum_re;
          grad_r[pol][in_pol][tap].im <= sum_im;
        end
      end
    end
  end

  // stage 3: normalized step and leak terms
  orm_trk_bank_t                    upd_bank;
  orm_tap_norm_t                    norm_r;
  logic           [UPD_COUNT_W-1:0] upd_count_r;
  logic           [     LOG2_W-1:0] step_log2;
  logic           [ MU_SHIFT_W-1:0] step_shift_r;
  orm_acc_set_t                     acc_r;
  orm_acc_set_t                     leak_r;
  orm_norm_prod_t                   prod_re_r    [NUM_POL][NUM_POL][FIR_TAPS];
  orm_norm_prod_t                   prod_im_r    [NUM_POL][NUM_POL][FIR_TAPS];
  step_t                            step_re_r    [NUM_POL][NUM_POL][FIR_TAPS];
  step_t                            step_im_r    [NUM_POL][NUM_POL][FIR_TAPS];

  assign upd_bank = i_trk_bank[stage_entry_r[2].id[SEG_IDX_W]];

  // larger step for the first updates of the tracking period
  always_comb begin
    step_log2 = upd_bank.mu_trk_log2;
    if (upd_count_r < UPD_COUNT_W'(TRK_FAST)) begin
      step_log2 = (upd_bank.mu_trk_log2 > LOG2_W'(TRK_BOOST)) ?
          upd_bank.mu_trk_log2 - LOG2_W'(TRK_BOOST) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      norm_r <= i_start_norm;
    end
  end

  always_ff @(posedge i_clk) begin
    step_shift_r <= MU_SHIFT_W'(step_log2) + MU_SHIFT_W'(norm_r.exp) - MU_SHIFT_W'(NORM_BASE);
  end

  function automatic orm_acc_t leak_of(input orm_acc_t value, input logic [LOG2_W-1:0] shift);
    round_t sum;
    if (shift == '0) begin
      return '0;
    end
    sum = round_t'(value) + (round_t'(1) <<< (shift - 1'b1));
    return ACC_W'(sum >>> shift);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          prod_re_r[pol][in_pol][tap] <= NORM_W'(grad_r[pol][in_pol][tap].re) *
              signed'(NORM_W'(norm_r.mant));
          prod_im_r[pol][in_pol][tap] <= NORM_W'(grad_r[pol][in_pol][tap].im) *
              signed'(NORM_W'(norm_r.mant));
          leak_r[pol][in_pol][tap].re <= leak_of(acc_r[pol][in_pol][tap].re, upd_bank.leak_log2);
          leak_r[pol][in_pol][tap].im <= leak_of(acc_r[pol][in_pol][tap].im, upd_bank.leak_log2);
        end
      end
    end
  end

  // stage 4: step shift
  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          step_re_r[pol][in_pol][tap] <= STEP_W'(orm_tap_step(
              prod_re_r[pol][in_pol][tap], step_shift_r, STEP_W
          ));
          step_im_r[pol][in_pol][tap] <= STEP_W'(orm_tap_step(
              prod_im_r[pol][in_pol][tap], step_shift_r, STEP_W
          ));
        end
      end
    end
  end

  // stage 5: accumulators
  logic acc_write;

  assign acc_write = stage_valid_r[4] && !stage_entry_r[4].retrain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      upd_count_r <= '0;
    end else if (acc_write && upd_count_r != '1) begin
      upd_count_r <= upd_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          if (i_start) begin
            acc_r[pol][in_pol][tap].re <= ACC_W'(i_start_taps[pol][in_pol][tap].re) <<< ACC_SHIFT;
            acc_r[pol][in_pol][tap].im <= ACC_W'(i_start_taps[pol][in_pol][tap].im) <<< ACC_SHIFT;
          end else if (acc_write) begin
            acc_r[pol][in_pol][tap].re <= ACC_W'(orm_tap_add3(
                TAP_WIDE_W'(acc_r[pol][in_pol][tap].re),
                TAP_WIDE_W'(leak_r[pol][in_pol][tap].re),
                TAP_WIDE_W'(step_re_r[pol][in_pol][tap]),
                ACC_W
            ));
            acc_r[pol][in_pol][tap].im <= ACC_W'(orm_tap_add3(
                TAP_WIDE_W'(acc_r[pol][in_pol][tap].im),
                TAP_WIDE_W'(leak_r[pol][in_pol][tap].im),
                TAP_WIDE_W'(step_im_r[pol][in_pol][tap]),
                ACC_W
            ));
          end
        end
      end
    end
  end

  // stage 6: taps for orm_meq
  localparam round_t ACC_HALF = round_t'(1) <<< (ACC_SHIFT - 1);

  function automatic logic signed [TAP_W-1:0] tap_of(input orm_acc_t acc);
    round_t sum;
    sum = round_t'(acc) + ACC_HALF;
    return TAP_W'(orm_tap_sat(TAP_WIDE_W'(out_round_t'(sum >>> ACC_SHIFT)), TAP_W));
  endfunction

  orm_tap_set_t out_taps_r;
  logic         out_retrain_r;
  orm_seg_id_t  out_id_r;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[5]) begin
      out_retrain_r <= stage_entry_r[5].retrain;
      out_id_r      <= stage_entry_r[5].id + orm_seg_id_t'(TRK_D);
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
          for (int tap = 0; tap < FIR_TAPS; tap++) begin
            out_taps_r[pol][in_pol][tap].re <= tap_of(acc_r[pol][in_pol][tap].re);
            out_taps_r[pol][in_pol][tap].im <= tap_of(acc_r[pol][in_pol][tap].im);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (stage_valid_r[5]) begin
      out_valid_r <= 1'b1;
    end else if (i_upd_take) begin
      out_valid_r <= 1'b0;
    end
  end

  assign o_upd_valid   = out_valid_r;
  assign o_upd_retrain = out_retrain_r;
  assign o_upd_id      = out_id_r;
  assign o_upd_taps    = out_taps_r;

  // ===========================================================================
  // Slot ownership
  // ===========================================================================

  // A slot belongs to its update from the report until the swap applies.
  logic [RGR_SLOT_W-1:0] applied_slot;

  assign applied_slot = RGR_SLOT_W'(i_applied_id - orm_seg_id_t'(TRK_D));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_busy_r <= '0;
    end else begin
      if (i_applied) begin
        slot_busy_r[applied_slot] <= 1'b0;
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
          rpt_acq_bank.mu_acq_log2,
          rpt_acq_bank.acq_max_pass,
          upd_bank.div_mse_thr,
          upd_bank.div_run,
          rpt_acq_bank.train_three_tap,
          rpt_acq_bank.train_h,
          rpt_acq_bank.tgt_ls_mode,
          rpt_acq_bank.tgt_three_tap,
          rpt_acq_bank.tgt_h
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_errors_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    side_valid_r[ERR_LAT-1] |-> err_valid)
  else $error("orm_tap_track: outcome without its pilot errors");

  ap_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    side_valid_r[ERR_LAT-1] |-> queue_ready)
  else $error("orm_tap_track: update queue full, an update was lost");

  ap_slot_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_rgr_valid |-> !slot_busy_r[i_rgr_id[RGR_SLOT_W-1:0]])
  else $error("orm_tap_track: regressor slot rewritten before its update applied");

  ap_slot_still_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pop && !head.retrain |-> slot_valid_r[head.id[RGR_SLOT_W-1:0]] && slot_id_r[head.id[RGR_SLOT_W-1:0]] == head.id)
  else $error("orm_tap_track: regressor of a queued update was lost");

  ap_take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_take |-> out_valid_r)
  else $error("orm_tap_track: outcome taken before it was ready");

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !busy && !queue_valid && !active_r)
  else $error("orm_tap_track: tracking started with outcomes in flight");
`endif

endmodule
