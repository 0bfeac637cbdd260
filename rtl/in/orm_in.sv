// =============================================================================
// orm_in.sv : input register, power detector and blanking
// =============================================================================

module orm_in
  import orm_pkg::*;
  import orm_in_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  orm_cfg_t    i_cfg,
    input  logic        i_rx_valid,
    input  orm_rx_vec_t i_rx_x,
    input  orm_rx_vec_t i_rx_y,
    output logic        o_valid,
    output orm_rx_vec_t o_x,
    output orm_rx_vec_t o_y,
    output logic        o_los,
    output logic        o_blank,
    output logic        o_los_event,
    output logic        o_blank_event,
    output orm_pwr_t    o_pwr_x,
    output orm_pwr_t    o_pwr_y
);

  typedef logic [GROUP_PWR_W-1:0] group_pwr_t;
  typedef group_pwr_t [PWR_GROUPS-1:0] group_vec_t;
  typedef logic [WINDOW_SUM_W-1:0] window_sum_t;

  // The unit reads the power and blanking fields only
  logic unused_cfg;

  assign unused_cfg = ^i_cfg;

  // ===========================================================================
  // Sample power
  // ===========================================================================

  function automatic logic [SMP_PWR_W-1:0] sample_power(input orm_rx_smp_t sample);
    logic signed [SMP_PWR_W-1:0] re_sq;
    logic signed [SMP_PWR_W-1:0] im_sq;
    re_sq = SMP_PWR_W'(sample.re * sample.re);
    im_sq = SMP_PWR_W'(sample.im * sample.im);
    return SMP_PWR_W'(re_sq) + SMP_PWR_W'(im_sq);
  endfunction

  function automatic group_vec_t group_power(input orm_rx_vec_t samples);
    group_vec_t sums;
    for (int g = 0; g < PWR_GROUPS; g++) begin
      sums[g] = '0;
      for (int s = 0; s < PWR_GROUP; s++) begin
        sums[g] = sums[g] + GROUP_PWR_W'(sample_power(samples[g*PWR_GROUP+s]));
      end
    end
    return sums;
  endfunction

  // floor((sum + SMP_PER_CLK / 2) / SMP_PER_CLK), at most 32768
  function automatic orm_pwr_t beat_power(input group_vec_t sums);
    logic [BEAT_SUM_W-1:0] total;
    total = '0;
    for (int g = 0; g < PWR_GROUPS; g++) begin
      total = total + BEAT_SUM_W'(sums[g]);
    end
    return PWR_W'(orm_round(orm_arith_t'(total), BEAT_SHIFT));
  endfunction

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  logic        valid_s1_r;
  logic        valid_s2_r;
  logic        valid_s3_r;
  logic        valid_s4_r;
  logic        valid_s5_r;
  orm_rx_vec_t x_s1_r;
  orm_rx_vec_t y_s1_r;
  orm_rx_vec_t x_s2_r;
  orm_rx_vec_t y_s2_r;
  orm_rx_vec_t x_s3_r;
  orm_rx_vec_t y_s3_r;
  orm_rx_vec_t x_s4_r;
  orm_rx_vec_t y_s4_r;
  orm_rx_vec_t x_s5_r;
  orm_rx_vec_t y_s5_r;
  group_vec_t  group_x_s2_r;
  group_vec_t  group_y_s2_r;
  orm_pwr_t    pwr_x_s3_r;
  orm_pwr_t    pwr_y_s3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= 1'b0;
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid_s4_r <= 1'b0;
      valid_s5_r <= 1'b0;
    end else begin
      valid_s1_r <= i_rx_valid;
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
      valid_s4_r <= valid_s3_r;
      valid_s5_r <= valid_s4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    x_s1_r       <= i_rx_x;
    y_s1_r       <= i_rx_y;
    x_s2_r       <= x_s1_r;
    y_s2_r       <= y_s1_r;
    group_x_s2_r <= group_power(x_s1_r);
    group_y_s2_r <= group_power(y_s1_r);
    x_s3_r       <= x_s2_r;
    y_s3_r       <= y_s2_r;
    pwr_x_s3_r   <= beat_power(group_x_s2_r);
    pwr_y_s3_r   <= beat_power(group_y_s2_r);
    x_s4_r       <= x_s3_r;
    y_s4_r       <= y_s3_r;
    x_s5_r       <= x_s4_r;
    y_s5_r       <= y_s4_r;
  end

  // ===========================================================================
  // Blanking
  // ===========================================================================

  logic             dark;
  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] run_nxt;
  logic             blank_nxt;
  logic             blank_prev_r;
  logic             blank_s4_r;
  logic             blank_s5_r;
  logic             blank_event_s4_r;
  logic             blank_event_s5_r;

  assign dark = (pwr_x_s3_r < i_cfg.blank_thr) && (pwr_y_s3_r < i_cfg.blank_thr);

  always_comb begin
    run_nxt = '0;
    if (dark) begin
      run_nxt = (run_r == '1) ? run_r : run_r + 1'b1;
    end
  end

  assign blank_nxt = (i_cfg.blank_run != '0) && (run_nxt >= i_cfg.blank_run);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r            <= '0;
      blank_prev_r     <= 1'b0;
      blank_s4_r       <= 1'b0;
      blank_s5_r       <= 1'b0;
      blank_event_s4_r <= 1'b0;
      blank_event_s5_r <= 1'b0;
    end else begin
      if (valid_s3_r) begin
        run_r        <= run_nxt;
        blank_prev_r <= blank_nxt;
      end
      blank_s4_r       <= valid_s3_r && blank_nxt;
      blank_event_s4_r <= valid_s3_r && blank_nxt && !blank_prev_r;
      blank_s5_r       <= blank_s4_r;
      blank_event_s5_r <= blank_event_s4_r;
    end
  end

  // ===========================================================================
  // Window mean
  // ===========================================================================

  logic        [WINDOW_LOG_W-1:0] window_log_r;
  logic        [WINDOW_LOG_W-1:0] window_log;
  logic        [WINDOW_CNT_W-1:0] window_cnt_r;
  logic                           window_last;
  window_sum_t                    acc_x_r;
  window_sum_t                    acc_y_r;
  window_sum_t                    acc_x_nxt;
  window_sum_t                    acc_y_nxt;
  window_sum_t                    total_x_r;
  window_sum_t                    total_y_r;
  logic        [WINDOW_LOG_W-1:0] total_log_r;
  logic                           window_end_s4_r;
  logic                           window_end_s5_r;
  orm_pwr_t                       mean_x_r;
  orm_pwr_t                       mean_y_r;

  // The window length is taken at the window's first beat and held
  assign window_log  = (window_cnt_r == '0) ? i_cfg.pwr_window_log2 : window_log_r;
  assign window_last = (window_cnt_r == WINDOW_CNT_W'((1 << window_log) - 1));

  assign acc_x_nxt   = ((window_cnt_r == '0) ? '0 : acc_x_r) + WINDOW_SUM_W'(pwr_x_s3_r);
  assign acc_y_nxt   = ((window_cnt_r == '0) ? '0 : acc_y_r) + WINDOW_SUM_W'(pwr_y_s3_r);

  function automatic orm_pwr_t window_mean(input window_sum_t total,
                                           input logic [WINDOW_LOG_W-1:0] shift);
    return PWR_W'(orm_round(orm_arith_t'(total), int'(shift)));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_cnt_r    <= '0;
      window_log_r    <= '0;
      window_end_s4_r <= 1'b0;
      window_end_s5_r <= 1'b0;
      mean_x_r        <= '0;
      mean_y_r        <= '0;
    end else begin
      if (valid_s3_r) begin
        window_log_r <= window_log;
        window_cnt_r <= window_last ? '0 : window_cnt_r + 1'b1;
      end
      window_end_s4_r <= valid_s3_r && window_last;
      window_end_s5_r <= window_end_s4_r;
      if (window_end_s4_r) begin
        mean_x_r <= window_mean(total_x_r, total_log_r);
        mean_y_r <= window_mean(total_y_r, total_log_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_s3_r) begin
      acc_x_r <= acc_x_nxt;
      acc_y_r <= acc_y_nxt;
    end
    if (valid_s3_r && window_last) begin
      total_x_r   <= acc_x_nxt;
      total_y_r   <= acc_y_nxt;
      total_log_r <= window_log;
    end
  end

  // ===========================================================================
  // Loss of signal
  // ===========================================================================

  logic [PWR_W:0] leave_thr;
  logic           los_r;
  logic           los_nxt;

  assign leave_thr = {1'b0, i_cfg.los_thr} + {1'b0, i_cfg.los_hyst};

  always_comb begin
    los_nxt = los_r;
    if (window_end_s5_r) begin
      if (!los_r && ((mean_x_r < i_cfg.los_thr) || (mean_y_r < i_cfg.los_thr))) begin
        los_nxt = 1'b1;
      end else if (los_r && ({1'b0, mean_x_r} > leave_thr) && ({1'b0, mean_y_r} > leave_thr)) begin
        los_nxt = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic        out_valid_r;
  orm_rx_vec_t out_x_r;
  orm_rx_vec_t out_y_r;
  logic        out_los_r;
  logic        out_blank_r;
  logic        out_los_event_r;
  logic        out_blank_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      los_r             <= 1'b0;
      out_valid_r       <= 1'b0;
      out_los_r         <= 1'b0;
      out_blank_r       <= 1'b0;
      out_los_event_r   <= 1'b0;
      out_blank_event_r <= 1'b0;
    end else begin
      los_r             <= los_nxt;
      out_valid_r       <= valid_s5_r;
      out_los_r         <= los_nxt;
      out_blank_r       <= valid_s5_r ? blank_s5_r : out_blank_r;
      out_los_event_r   <= valid_s5_r && los_nxt && !los_r;
      out_blank_event_r <= blank_event_s5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_x_r <= x_s5_r;
    out_y_r <= y_s5_r;
  end

  assign o_valid       = out_valid_r;
  assign o_x           = out_x_r;
  assign o_y           = out_y_r;
  assign o_los         = out_los_r;
  assign o_blank       = out_blank_r;
  assign o_los_event   = out_los_event_r;
  assign o_blank_event = out_blank_event_r;
  assign o_pwr_x       = mean_x_r;
  assign o_pwr_y       = mean_y_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_flags_need_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_los_event || o_blank_event) |-> o_valid)
  else $error("orm_in: entry event on a bubble");

  ap_los_event_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_los_event |-> o_los)
  else $error("orm_in: loss of signal event without its level");

  ap_blank_event_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blank_event |-> o_blank)
  else $error("orm_in: blanking event without its level");

  ap_los_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (los_nxt != los_r) |-> window_end_s5_r)
  else $error("orm_in: loss of signal changed inside a window");

  ap_blank_needs_dark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_s3_r && blank_nxt) |-> dark)
  else $error("orm_in: blanked beat above the blanking threshold");

  ap_window_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end_s4_r |-> valid_s4_r)
  else $error("orm_in: window ended on a bubble");
`endif

endmodule
