// =============================================================================
// orm_tap_dd.sv : data-position regressors, decisions and errors
// =============================================================================

module orm_tap_dd
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    // link C, behind the input register of orm_tap
    input  logic                         i_valid,
    input  orm_tag_t                     i_tag,
    input  orm_drot_vec_t                i_x,
    input  orm_drot_vec_t                i_y,
    // link E
    input  logic                         i_rot_valid,
    input  orm_tag_t                     i_rot_tag,
    input  orm_sym_vec_t                 i_rot_x,
    input  orm_sym_vec_t                 i_rot_y,
    input  orm_phase_vec_t               i_rot_phase,
    // decisions from orm_bcjr
    input  logic                         i_dec_valid,
    input  orm_tag_t                     i_dec_tag,
    input  orm_dec_vec_t   [NUM_DIM-1:0] i_dec,
    input  orm_trk_tgt_t   [        1:0] i_trk_tgt,
    // decision state of a queried segment
    input  orm_seg_id_t                  i_query_id,
    output logic                         o_dec_ended,
    output logic                         o_dec_whole,
    // one data position of a segment, a clock after the read
    input  logic                         i_rd_en,
    input  orm_dd_addr_t                 i_rd_addr,
    output orm_dd_rgr_t                  o_rgr,
    output orm_dd_err_t                  o_err
);

  localparam int HIST_SMP = FIR_TAPS - 1;
  localparam int COMB_SMP = SMP_PER_CLK + HIST_SMP;
  localparam int TERM_W = TGT_W + 3;
  localparam int PROD_W = ERR_W + NCO_TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int ROUND_W = SUM_W + 1;
  localparam int QUOTIENT_W = ROUND_W - NCO_SIN_FRAC;
  localparam int IDX_SHIFT = PHASE_W - NCO_IDX_W;
  localparam logic [PHASE_W-1:0] IDX_HALF = PHASE_W'(1) << (IDX_SHIFT - 1);

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic signed [QUOTIENT_W-1:0] quotient_t;

  localparam round_t ROUND_HALF = round_t'(1) <<< (NCO_SIN_FRAC - 1);

  function automatic orm_err_t err_of(input sum_t sum);
    round_t rounded;
    rounded = round_t'(sum) + ROUND_HALF;
    return ERR_W'(orm_tap_sat(TAP_WIDE_W'(quotient_t'(rounded >>> NCO_SIN_FRAC)), ERR_W));
  endfunction

  // ===========================================================================
  // Position table checks
  // ===========================================================================

  for (genvar j = 0; j < DD_M; j++) begin : g_table
    if (DD_POS[j] < DD_FIRST_MIN || DD_POS[j] > DD_LAST_MAX) begin : g_range
      $error("orm_tap_dd: data position %0d outside the segment's own windows", DD_POS[j]);
    end
    if (j > 0) begin : g_gap
      if (DD_POS[j] - DD_POS[j-1] < DD_GAP_MIN) begin : g_close
        $error("orm_tap_dd: data positions %0d and %0d share a beat", DD_POS[j-1], DD_POS[j]);
      end
    end
  end

  // ===========================================================================
  // Regressor windows from link C
  // ===========================================================================

  // index 0 is the newest sample
  orm_drot_smp_t [NUM_POL-1:0][HIST_SMP-1:0] hist_r;
  orm_drot_smp_t [NUM_POL-1:0][COMB_SMP-1:0] comb;

  always_comb begin
    for (int smp = 0; smp < SMP_PER_CLK; smp++) begin
      comb[POL_X][smp] = i_x[SMP_PER_CLK-1-smp];
      comb[POL_Y][smp] = i_y[SMP_PER_CLK-1-smp];
    end
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int smp = 0; smp < HIST_SMP; smp++) begin
        comb[pol][SMP_PER_CLK+smp] = hist_r[pol][smp];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        hist_r[pol] <= comb[pol][HIST_SMP-1:0];
      end
    end
  end

  logic                         rgr_wr;
  orm_dd_j_t                    rgr_j;
  orm_dd_rgr_t                  rgr_word;
  logic        [RGR_SLOT_W-1:0] in_slot;

  assign in_slot = RGR_SLOT_W'(orm_seg_id(i_tag.epoch, i_tag.seg));

  always_comb begin
    int newest;
    rgr_wr   = 1'b0;
    rgr_j    = '0;
    rgr_word = '0;
    newest   = 0;
    for (int j = 0; j < DD_M; j++) begin
      if (i_valid && !i_tag.pre && int'(i_tag.beat) == orm_dd_win_beat(orm_dd_j_t'(j))) begin
        newest = SMP_PER_CLK - 1 - (2 * DD_POS[j] + FIR_TAPS / 2) % SMP_PER_CLK;
        rgr_wr = 1'b1;
        rgr_j  = orm_dd_j_t'(j);
        for (int pol = 0; pol < NUM_POL; pol++) begin
          for (int tap = 0; tap < FIR_TAPS; tap++) begin
            rgr_word[pol][tap] = comb[pol][newest+tap];
          end
        end
      end
    end
  end

  orm_ram_1r1w #(
      .WORDS(DD_WORDS),
      .WIDTH($bits(orm_dd_rgr_t))
  ) u_rgr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rgr),
      .i_wr_en  (rgr_wr),
      .i_wr_addr(orm_dd_addr(in_slot, rgr_j)),
      .i_wr_data(rgr_word)
  );

  // ===========================================================================
  // Rotated symbols and phases from link E
  // ===========================================================================

  logic        rot_wr;
  orm_dd_j_t   rot_j;
  orm_dd_rot_t rot_word;
  orm_seg_id_t rot_id;

  assign rot_id = orm_seg_id(i_rot_tag.epoch, i_rot_tag.seg);

  always_comb begin
    rot_wr   = 1'b0;
    rot_j    = '0;
    rot_word = '0;
    for (int j = 0; j < DD_M; j++) begin
      if (i_rot_valid && !i_rot_tag.pre && int'(i_rot_tag.beat) == orm_dd_beat(
              orm_dd_j_t'(j)
          )) begin
        rot_wr         = 1'b1;
        rot_j          = orm_dd_j_t'(j);
        rot_word.x     = i_rot_x[DD_POS[j]%SYM_PER_CLK];
        rot_word.y     = i_rot_y[DD_POS[j]%SYM_PER_CLK];
        rot_word.phase = i_rot_phase[DD_POS[j]%SYM_PER_CLK];
      end
    end
  end

  logic         rot_rd_en;
  orm_dd_addr_t rot_rd_addr;
  orm_dd_rot_t  rot_rd_data;

  orm_ram_1r1w #(
      .WORDS(DD_WORDS),
      .WIDTH($bits(orm_dd_rot_t))
  ) u_rot (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rot_rd_en),
      .i_rd_addr(rot_rd_addr),
      .o_rd_data(rot_rd_data),
      .i_wr_en  (rot_wr),
      .i_wr_addr(orm_dd_addr(rot_id[RGR_SLOT_W-1:0], rot_j)),
      .i_wr_data(rot_word)
  );

  // ===========================================================================
  // Decision input and segment runs
  // ===========================================================================

  logic                       dec_valid_r;
  orm_tag_t                   dec_tag_r;
  orm_dec_vec_t [NUM_DIM-1:0] dec_r;
  orm_dec_vec_t [NUM_DIM-1:0] prev_dec_r;
  orm_seg_id_t                dec_id;
  logic                       dec_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= i_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    dec_tag_r <= i_dec_tag;
    dec_r     <= i_dec;
    if (dec_valid_r) begin
      prev_dec_r <= dec_r;
    end
  end

  assign dec_id   = orm_seg_id(dec_tag_r.epoch, dec_tag_r.seg);
  assign dec_beat = dec_valid_r && !dec_tag_r.pre;

  // The decisions of a segment are whole when its beats come in order, each
  // with tag.good set.
  localparam int BEAT_COUNT_W = $clog2(SEG_BEATS + 1);

  orm_seg_id_t                    run_id_r;
  logic                           run_ok_r;
  logic        [BEAT_COUNT_W-1:0] run_next_r;
  logic                           run_ok;
  logic                           run_end;

  always_comb begin
    if (dec_tag_r.first) begin
      run_ok = dec_tag_r.good && dec_tag_r.beat == '0;
    end else begin
      run_ok = run_ok_r && dec_tag_r.good && dec_id == run_id_r &&
          BEAT_COUNT_W'(dec_tag_r.beat) == run_next_r;
    end
  end

  assign run_end = dec_beat && dec_tag_r.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_ok_r <= 1'b0;
    end else if (dec_beat) begin
      run_ok_r <= run_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_beat) begin
      run_id_r   <= dec_tag_r.first ? dec_id : run_id_r;
      run_next_r <= BEAT_COUNT_W'(dec_tag_r.beat) + 1'b1;
    end
  end

  // ===========================================================================
  // Target output of the decided symbols
  // ===========================================================================

  logic         dec_pos;
  orm_dd_j_t    dec_j;
  orm_trk_tgt_t dec_tgt;
  orm_err_t     target  [NUM_DIM];

  assign dec_tgt = i_trk_tgt[dec_tag_r.epoch[0]];

  always_comb begin
    int         lane;
    orm_level_t level;
    term_t      term;
    lane    = 0;
    level   = '0;
    term    = '0;
    dec_pos = 1'b0;
    dec_j   = '0;
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      target[dim] = '0;
    end
    for (int j = 0; j < DD_M; j++) begin
      if (int'(dec_tag_r.beat) == orm_dd_beat(orm_dd_j_t'(j))) begin
        dec_pos = dec_beat;
        dec_j   = orm_dd_j_t'(j);
        for (int dim = 0; dim < NUM_DIM; dim++) begin
          for (int tap = 0; tap < TGT_TAPS; tap++) begin
            lane = DD_POS[j] % SYM_PER_CLK - tap;
            if (lane >= 0) begin
              level = dec_r[dim][lane];
            end else begin
              level = prev_dec_r[dim][lane+SYM_PER_CLK];
            end
            term = TERM_W'(signed'(dec_tgt.c[dim][tap])) * TERM_W'(orm_level_value(level));
            if (tap < TGT_TAPS - 1 || dec_tgt.three_tap) begin
              target[dim] = target[dim] + ERR_W'(term);
            end
          end
        end
      end
    end
  end

  assign rot_rd_en   = dec_pos;
  assign rot_rd_addr = orm_dd_addr(dec_id[RGR_SLOT_W-1:0], dec_j);

  // ===========================================================================
  // Error pipeline
  // ===========================================================================

  // stage 1: target, rotated symbol from the RAM
  localparam int ERR_STAGES = 5;

  logic         [ERR_STAGES-1:0] stage_valid_r;
  logic         [ERR_STAGES-1:0] stage_beat_r;
  logic         [ERR_STAGES-1:0] stage_end_r;
  orm_dd_addr_t                  stage_addr_r  [ERR_STAGES];
  orm_seg_id_t                   stage_id_r    [ERR_STAGES];
  logic                          stage_whole_r [ERR_STAGES];
  orm_err_t                      target_r      [   NUM_DIM];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_beat_r  <= '0;
      stage_end_r   <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[ERR_STAGES-2:0], dec_pos};
      stage_beat_r  <= {stage_beat_r[ERR_STAGES-2:0], dec_beat};
      stage_end_r   <= {stage_end_r[ERR_STAGES-2:0], run_end};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_addr_r[0]  <= rot_rd_addr;
    stage_id_r[0]    <= dec_id;
    stage_whole_r[0] <= run_ok && dec_tag_r.beat == BEAT_W'(SEG_BEATS - 1);
    for (int stage = 1; stage < ERR_STAGES; stage++) begin
      stage_addr_r[stage]  <= stage_addr_r[stage-1];
      stage_id_r[stage]    <= stage_id_r[stage-1];
      stage_whole_r[stage] <= stage_whole_r[stage-1];
    end
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      target_r[dim] <= target[dim];
    end
  end

  // stage 2: error before rotation, table index
  orm_cerr_t    raw_r [NUM_POL];
  orm_nco_idx_t idx_r;

  always_ff @(posedge i_clk) begin
    raw_r[POL_X].re <= target_r[DIM_XI] - (ERR_W'(rot_rd_data.x.re) <<< 1);
    raw_r[POL_X].im <= target_r[DIM_XQ] - (ERR_W'(rot_rd_data.x.im) <<< 1);
    raw_r[POL_Y].re <= target_r[DIM_YI] - (ERR_W'(rot_rd_data.y.re) <<< 1);
    raw_r[POL_Y].im <= target_r[DIM_YQ] - (ERR_W'(rot_rd_data.y.im) <<< 1);
    idx_r           <= NCO_IDX_W'((rot_rd_data.phase + IDX_HALF) >> IDX_SHIFT);
  end

  // stage 3: sine and cosine
  orm_trig_t pos_sin;
  orm_trig_t pos_cos;
  orm_cerr_t raw_b_r [NUM_POL];

  orm_cfo_sincos u_sincos (
      .i_clk(i_clk),
      .i_idx(idx_r),
      .o_sin(pos_sin),
      .o_cos(pos_cos)
  );

  always_ff @(posedge i_clk) begin
    raw_b_r <= raw_r;
  end

  // stage 4: products
  prod_t re_cos_r[NUM_POL];
  prod_t im_sin_r[NUM_POL];
  prod_t im_cos_r[NUM_POL];
  prod_t re_sin_r[NUM_POL];

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      re_cos_r[pol] <= PROD_W'(raw_b_r[pol].re) * PROD_W'(pos_cos);
      im_sin_r[pol] <= PROD_W'(raw_b_r[pol].im) * PROD_W'(pos_sin);
      im_cos_r[pol] <= PROD_W'(raw_b_r[pol].im) * PROD_W'(pos_cos);
      re_sin_r[pol] <= PROD_W'(raw_b_r[pol].re) * PROD_W'(pos_sin);
    end
  end

  // stage 5: rounded errors, written to the error RAM
  orm_dd_err_t err_r;

  always_ff @(posedge i_clk) begin
    err_r.x.re <= err_of(SUM_W'(re_cos_r[POL_X]) - SUM_W'(im_sin_r[POL_X]));
    err_r.x.im <= err_of(SUM_W'(im_cos_r[POL_X]) + SUM_W'(re_sin_r[POL_X]));
    err_r.y.re <= err_of(SUM_W'(re_cos_r[POL_Y]) - SUM_W'(im_sin_r[POL_Y]));
    err_r.y.im <= err_of(SUM_W'(im_cos_r[POL_Y]) + SUM_W'(re_sin_r[POL_Y]));
  end

  orm_ram_1r1w #(
      .WORDS(DD_WORDS),
      .WIDTH($bits(orm_dd_err_t))
  ) u_err (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_err),
      .i_wr_en  (stage_valid_r[ERR_STAGES-1]),
      .i_wr_addr(stage_addr_r[ERR_STAGES-1]),
      .i_wr_data(err_r)
  );

  // ===========================================================================
  // Ended decisions, by slot
  // ===========================================================================

  // A segment's end is marked with its last error write, so a read on the
  // next clock finds every error of it. A beat of a later segment tells
  // that the decisions of an earlier one are missing. It goes through the
  // same stages, so that it never overtakes the end of the segment before.
  logic        [ RGR_SLOTS-1:0] done_r;
  logic        [ RGR_SLOTS-1:0] whole_r;
  orm_seg_id_t                  done_id_r      [RGR_SLOTS];
  logic                         latest_valid_r;
  orm_seg_id_t                  latest_id_r;
  orm_seg_id_t                  end_id;
  logic        [RGR_SLOT_W-1:0] end_slot;

  assign end_id   = stage_id_r[ERR_STAGES-1];
  assign end_slot = end_id[RGR_SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r         <= '0;
      latest_valid_r <= 1'b0;
    end else begin
      if (stage_end_r[ERR_STAGES-1]) begin
        done_r[end_slot] <= 1'b1;
      end
      if (stage_beat_r[ERR_STAGES-1]) begin
        latest_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_end_r[ERR_STAGES-1]) begin
      whole_r[end_slot]   <= stage_whole_r[ERR_STAGES-1];
      done_id_r[end_slot] <= end_id;
    end
    if (stage_beat_r[ERR_STAGES-1]) begin
      latest_id_r <= end_id;
    end
  end

  logic [RGR_SLOT_W-1:0] query_slot;
  logic                  query_hit;

  assign query_slot  = i_query_id[RGR_SLOT_W-1:0];
  assign query_hit   = done_r[query_slot] && done_id_r[query_slot] == i_query_id;
  assign o_dec_whole = query_hit && whole_r[query_slot];
  assign o_dec_ended = query_hit || (latest_valid_r && orm_seg_before(i_query_id, latest_id_r));

  // only the position, epoch and quality fields of the tags are read
  logic unused_tags;
  assign unused_tags = ^{i_tag, i_rot_tag, dec_tag_r};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // segment of each slot of link E
  orm_seg_id_t rot_id_r[RGR_SLOTS];

  always_ff @(posedge i_clk) begin
    if (rot_wr) begin
      rot_id_r[rot_id[RGR_SLOT_W-1:0]] <= rot_id;
    end
  end

  ap_rot_before_decisions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_pos && dec_tag_r.good |-> rot_id_r[dec_id[RGR_SLOT_W-1:0]] == dec_id)
  else $error("orm_tap_dd: decisions of a segment before its link E beats");
`endif

endmodule
