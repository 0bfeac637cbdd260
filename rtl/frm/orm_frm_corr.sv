// =============================================================================
// orm_frm_corr.sv : sliding preamble correlator and peak flags
// =============================================================================

module orm_frm_corr
  import orm_pkg::*;
  import orm_frm_pkg::*;
(
    input  logic                             i_clk,
    input  logic           [      THR_W-1:0] i_corr_thr,
    input  logic                             i_valid,
    input  orm_rx_vec_t                      i_x,
    input  orm_rx_vec_t                      i_y,
    output logic           [SYM_PER_CLK-1:0] o_pass,
    output logic           [SYM_PER_CLK-1:0] o_peak,
    output orm_corr_pair_t [SYM_PER_CLK-1:0] o_corr
);

  localparam int WINDOW_SYM = HIST_BEATS * SYM_PER_CLK;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [EPWR_W-1:0] epwr_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic [CSQ_W-1:0] csq_t;
  typedef logic [QSQ_W-1:0] qsq_t;
  typedef logic [LIMIT_W-1:0] limit_t;
  typedef logic [SCALED_W-1:0] scaled_t;

  // Every register below advances once per valid input beat, so each stage
  // holds a fixed beat and a bubble changes only latency.
  logic step;

  assign step = i_valid;

  // ===========================================================================
  // Differential products, rounded
  // ===========================================================================

  function automatic logic signed [2*RX_W:0] cross_re(input orm_rx_smp_t now,
                                                      input orm_rx_smp_t prior);
    return (2 * RX_W + 1)'(now.re * prior.re) + (2 * RX_W + 1)'(now.im * prior.im);
  endfunction

  function automatic logic signed [2*RX_W:0] cross_im(input orm_rx_smp_t now,
                                                      input orm_rx_smp_t prior);
    return (2 * RX_W + 1)'(now.im * prior.re) - (2 * RX_W + 1)'(now.re * prior.im);
  endfunction

  function automatic logic [2*RX_W-1:0] power(input orm_rx_smp_t smp);
    return (2 * RX_W)'((2 * RX_W)'(smp.re * smp.re) + (2 * RX_W)'(smp.im * smp.im));
  endfunction

  function automatic orm_z_t round_z(input diff_t value);
    return Z_W'(orm_round(orm_arith_t'(value), CORR_SHIFT));
  endfunction

  function automatic orm_e_t round_e(input epwr_t value);
    return E_W'(orm_round(orm_arith_t'(value), CORR_SHIFT));
  endfunction

  orm_rx_smp_t last_x_r;
  orm_rx_smp_t last_y_r;
  orm_z_t      zr_now   [SYM_PER_CLK];
  orm_z_t      zi_now   [SYM_PER_CLK];
  orm_e_t      e_now    [SYM_PER_CLK];

  always_comb begin
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      orm_rx_smp_t x_before;
      orm_rx_smp_t y_before;
      diff_t       zr_full;
      diff_t       zi_full;
      epwr_t       e_full;
      x_before  = (m == 0) ? last_x_r : i_x[2*m-2];
      y_before  = (m == 0) ? last_y_r : i_y[2*m-2];
      zr_full   = DIFF_W'(cross_re(i_x[2*m], x_before)) + DIFF_W'(cross_re(i_y[2*m], y_before));
      zi_full   = DIFF_W'(cross_im(i_x[2*m], x_before)) + DIFF_W'(cross_im(i_y[2*m], y_before));
      e_full    = EPWR_W'(power(i_x[2*m])) + EPWR_W'(power(i_y[2*m]));
      zr_now[m] = round_z(zr_full);
      zi_now[m] = round_z(zi_full);
      e_now[m]  = round_e(e_full);
    end
  end

  // ===========================================================================
  // Symbol history, index 0 the oldest symbol of the window
  // ===========================================================================

  orm_z_t hist_zr_r[WINDOW_SYM];
  orm_z_t hist_zi_r[WINDOW_SYM];
  orm_e_t hist_e_r [WINDOW_SYM];

  always_ff @(posedge i_clk) begin
    if (step) begin
      last_x_r <= i_x[SMP_PER_CLK-2];
      last_y_r <= i_y[SMP_PER_CLK-2];
      for (int u = 0; u < WINDOW_SYM - SYM_PER_CLK; u++) begin
        hist_zr_r[u] <= hist_zr_r[u+SYM_PER_CLK];
        hist_zi_r[u] <= hist_zi_r[u+SYM_PER_CLK];
        hist_e_r[u]  <= hist_e_r[u+SYM_PER_CLK];
      end
      for (int m = 0; m < SYM_PER_CLK; m++) begin
        hist_zr_r[WINDOW_SYM-SYM_PER_CLK+m] <= zr_now[m];
        hist_zi_r[WINDOW_SYM-SYM_PER_CLK+m] <= zi_now[m];
        hist_e_r[WINDOW_SYM-SYM_PER_CLK+m]  <= e_now[m];
      end
    end
  end

  // ===========================================================================
  // Partial sums over groups of eight preamble symbols, and window power
  // ===========================================================================

  group_t    part_re_r[SYM_PER_CLK][CORR_GROUPS];
  group_t    part_im_r[SYM_PER_CLK][CORR_GROUPS];
  orm_qpwr_t qpwr_s3_r[SYM_PER_CLK];

  for (genvar a = 0; a < SYM_PER_CLK; a++) begin : g_offset
    for (genvar g = 0; g < CORR_GROUPS; g++) begin : g_group
      group_t term_re[CORR_GROUP];
      group_t term_im[CORR_GROUP];
      group_t sum_re;
      group_t sum_im;

      // The reference is a constant from -2 to 2, so each term is a shift and an add
      for (genvar t = 0; t < CORR_GROUP; t++) begin : g_term
        localparam int K = g * CORR_GROUP + t;
        localparam int REF_RE = (K == 0) ? 0 : pre_ref_re(K);
        localparam int REF_IM = (K == 0) ? 0 : pre_ref_im(K);

        assign term_re[t] = GROUP_W'(hist_zr_r[a+K]) * GROUP_W'(REF_RE)
                          + GROUP_W'(hist_zi_r[a+K]) * GROUP_W'(REF_IM);
        assign term_im[t] = GROUP_W'(hist_zi_r[a+K]) * GROUP_W'(REF_RE)
                          - GROUP_W'(hist_zr_r[a+K]) * GROUP_W'(REF_IM);
      end

      always_comb begin
        sum_re = '0;
        sum_im = '0;
        for (int t = 0; t < CORR_GROUP; t++) begin
          sum_re = sum_re + term_re[t];
          sum_im = sum_im + term_im[t];
        end
      end

      always_ff @(posedge i_clk) begin
        if (step) begin
          part_re_r[a][g] <= sum_re;
          part_im_r[a][g] <= sum_im;
        end
      end
    end

    orm_qpwr_t qpwr_nxt;

    always_comb begin
      qpwr_nxt = '0;
      for (int k = 0; k < PRE_SYM; k++) begin
        qpwr_nxt = qpwr_nxt + QPWR_W'(hist_e_r[a+k]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (step) begin
        qpwr_s3_r[a] <= qpwr_nxt;
      end
    end
  end

  // ===========================================================================
  // Correlation, squares and threshold
  // ===========================================================================

  // The limit thr * Q^2 is formed as two products, of the low QSQ_CUT bits of
  // Q^2 and of the rest, so no product needs a carry chain much longer than
  // 25 bits.
  localparam int QSQ_CUT = 17;
  localparam int PART_LO_W = QSQ_CUT + THR_W;
  localparam int PART_HI_W = QSQ_W - QSQ_CUT + THR_W;

  typedef logic [PART_LO_W-1:0] part_lo_t;
  typedef logic [PART_HI_W-1:0] part_hi_t;

  // Each offset has its own copy of the threshold register, because one
  // register bit driving all sixteen products was the slowest net before
  // buffering. The copies load on the same clock, so a commit still reaches
  // the comparison one clock later.
  logic [THR_W-1:0] thr_r[SYM_PER_CLK];

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < SYM_PER_CLK; a++) begin
      thr_r[a] <= i_corr_thr;
    end
  end

  orm_corr_t                        corr_re_nxt  [SYM_PER_CLK];
  orm_corr_t                        corr_im_nxt  [SYM_PER_CLK];
  orm_corr_t                        corr_re_s4_r [SYM_PER_CLK];
  orm_corr_t                        corr_im_s4_r [SYM_PER_CLK];
  qsq_t                             sq_q_s4_r    [SYM_PER_CLK];
  csq_t                             sq_re_s5_r   [SYM_PER_CLK];
  csq_t                             sq_im_s5_r   [SYM_PER_CLK];
  part_lo_t                         limit_lo_s5_r[SYM_PER_CLK];
  part_hi_t                         limit_hi_s5_r[SYM_PER_CLK];
  orm_metric_t                      metric_s6_r  [SYM_PER_CLK];
  limit_t                           limit_s6_r   [SYM_PER_CLK];

  orm_corr_pair_t [SYM_PER_CLK-1:0] corr_s5_r;
  orm_corr_pair_t [SYM_PER_CLK-1:0] corr_s6_r;
  orm_corr_pair_t [SYM_PER_CLK-1:0] corr_s7_r;
  orm_corr_pair_t [SYM_PER_CLK-1:0] corr_s8_r;

  always_comb begin
    for (int a = 0; a < SYM_PER_CLK; a++) begin
      corr_re_nxt[a] = '0;
      corr_im_nxt[a] = '0;
      for (int g = 0; g < CORR_GROUPS; g++) begin
        corr_re_nxt[a] = corr_re_nxt[a] + CORR_W'(part_re_r[a][g]);
        corr_im_nxt[a] = corr_im_nxt[a] + CORR_W'(part_im_r[a][g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      for (int a = 0; a < SYM_PER_CLK; a++) begin
        corr_re_s4_r[a] <= corr_re_nxt[a];
        corr_im_s4_r[a] <= corr_im_nxt[a];
        sq_q_s4_r[a]    <= QSQ_W'(qpwr_s3_r[a]) * QSQ_W'(qpwr_s3_r[a]);

        sq_re_s5_r[a]   <= CSQ_W'(corr_re_s4_r[a] * corr_re_s4_r[a]);
        sq_im_s5_r[a]   <= CSQ_W'(corr_im_s4_r[a] * corr_im_s4_r[a]);
        limit_lo_s5_r[a] <= PART_LO_W'(sq_q_s4_r[a][QSQ_CUT-1:0]) * PART_LO_W'(thr_r[a]);
        limit_hi_s5_r[a] <= PART_HI_W'(sq_q_s4_r[a][QSQ_W-1:QSQ_CUT]) * PART_HI_W'(thr_r[a]);
        corr_s5_r[a].re <= corr_re_s4_r[a];
        corr_s5_r[a].im <= corr_im_s4_r[a];

        metric_s6_r[a]  <= METRIC_W'(sq_re_s5_r[a]) + METRIC_W'(sq_im_s5_r[a]);
        limit_s6_r[a]   <= LIMIT_W'(limit_lo_s5_r[a]) + (LIMIT_W'(limit_hi_s5_r[a]) << QSQ_CUT);
      end
      corr_s6_r <= corr_s5_r;
      corr_s7_r <= corr_s6_r;
      corr_s8_r <= corr_s7_r;
    end
  end

  // ===========================================================================
  // Threshold and local maximum
  // ===========================================================================

  orm_metric_t                   metric_s7_r         [SYM_PER_CLK];
  logic        [SYM_PER_CLK-1:0] pass_s7_r;
  logic        [SYM_PER_CLK-1:0] above_prev_s7_r;
  logic        [SYM_PER_CLK-1:0] not_below_next_s7_r;
  logic        [SYM_PER_CLK-1:0] pass_s8_r;
  logic        [SYM_PER_CLK-1:0] peak_s8_r;
  logic        [SYM_PER_CLK-1:0] not_below_next;

  always_ff @(posedge i_clk) begin
    if (step) begin
      for (int a = 0; a < SYM_PER_CLK; a++) begin
        orm_metric_t prior;
        prior = (a == 0) ? metric_s7_r[SYM_PER_CLK-1] : metric_s6_r[a-1];
        metric_s7_r[a]     <= metric_s6_r[a];
        pass_s7_r[a]       <= ({metric_s6_r[a], THR_FRAC'(0)} > SCALED_W'(limit_s6_r[a]));
        above_prev_s7_r[a] <= (metric_s6_r[a] > prior);
        if (a < SYM_PER_CLK - 1) begin
          not_below_next_s7_r[a] <= (metric_s6_r[a] >= metric_s6_r[a+1]);
        end else begin
          not_below_next_s7_r[a] <= 1'b0;
        end
      end
    end
  end

  // The last offset's right neighbour is offset 0 of the next beat, one stage behind
  always_comb begin
    not_below_next = not_below_next_s7_r;
    not_below_next[SYM_PER_CLK-1] = (metric_s7_r[SYM_PER_CLK-1] >= metric_s6_r[0]);
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      pass_s8_r <= pass_s7_r;
      peak_s8_r <= pass_s7_r & above_prev_s7_r & not_below_next;
    end
  end

  // ===========================================================================
  // Alignment with the gate
  // ===========================================================================

  if (FLAG_DELAY == 0) begin : g_no_delay
    assign o_pass = pass_s8_r;
    assign o_peak = peak_s8_r;
    assign o_corr = corr_s8_r;
  end else begin : g_delay
    logic           [SYM_PER_CLK-1:0] pass_dly_r[FLAG_DELAY];
    logic           [SYM_PER_CLK-1:0] peak_dly_r[FLAG_DELAY];
    orm_corr_pair_t [SYM_PER_CLK-1:0] corr_dly_r[FLAG_DELAY];

    always_ff @(posedge i_clk) begin
      if (step) begin
        pass_dly_r[0] <= pass_s8_r;
        peak_dly_r[0] <= peak_s8_r;
        corr_dly_r[0] <= corr_s8_r;
        for (int k = 1; k < FLAG_DELAY; k++) begin
          pass_dly_r[k] <= pass_dly_r[k-1];
          peak_dly_r[k] <= peak_dly_r[k-1];
          corr_dly_r[k] <= corr_dly_r[k-1];
        end
      end
    end

    assign o_pass = pass_dly_r[FLAG_DELAY-1];
    assign o_peak = peak_dly_r[FLAG_DELAY-1];
    assign o_corr = corr_dly_r[FLAG_DELAY-1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (PRE_SYM % CORR_GROUP == 0 && PRE_SYM % SYM_PER_CLK == 0)
    else $fatal(1, "orm_frm_corr: preamble does not split into groups and beats");
  end

`endif

endmodule
