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
    group_x_s2_r <= group_power(x_s1_r);
    group_y_s2_r <= group_power(y_s1_r);
    pwr_x_s3_r   <= beat_power(group_x_s2_r);
    pwr_y_s3_r   <= beat_power(group_y_s2_r);
  end

  // ===========================================================================
  // Blanking
  // ===========================================================================

  logic              dark;
  logic [ RUN_W-1:0] run_r;
  logic [ RUN_W-1:0] run_nxt;
  logic [ RUN_W-1:0] run_need;
  logic              blank_nxt;
  logic [BACK_W-1:0] blank_back_nxt;
  logic              blank_s4_r;
  logic              blank_s5_r;
  logic [BACK_W-1:0] blank_back_s4_r;
  logic [BACK_W-1:0] blank_back_s5_r;

  assign dark = (pwr_x_s3_r < i_cfg.blank_thr) && (pwr_y_s3_r < i_cfg.blank_thr);

  // The run saturates at BLANK_RUN_MAX, which every longer blank_run acts as.
  always_comb begin
    run_nxt = '0;
    if (dark) begin
      run_nxt = (run_r == RUN_W'(BLANK_RUN_MAX)) ? run_r : run_r + 1'b1;
    end
  end

  assign run_need = (i_cfg.blank_run > 8'(BLANK_RUN_MAX)) ? RUN_W'(BLANK_RUN_MAX)
                                                            : RUN_W'(i_cfg.blank_run);
  assign blank_nxt = (i_cfg.blank_run != '0) && (run_nxt >= run_need);

  // A blanked beat also blanks the dark beats of its run that came before it.
  assign blank_back_nxt = blank_nxt ? BACK_W'(run_nxt - 1'b1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r           <= '0;
      blank_s4_r      <= 1'b0;
      blank_s5_r      <= 1'b0;
      blank_back_s4_r <= '0;
      blank_back_s5_r <= '0;
    end else begin
      if (valid_s3_r) begin
        run_r <= run_nxt;
      end
      blank_s4_r      <= valid_s3_r && blank_nxt;
      blank_back_s4_r <= valid_s3_r ? blank_back_nxt : '0;
      blank_s5_r      <= blank_s4_r;
      blank_back_s5_r <= blank_back_s4_r;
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
  logic        [      BACK_W-1:0] window_back_s5_r;
  orm_pwr_t                       mean_x_r;
  orm_pwr_t                       mean_y_r;

  // The window length is taken at the window's first beat and held
  assign window_log  = (window_cnt_r == '0) ? i_cfg.pwr_window_log2 : window_log_r;
  assign window_last = (window_cnt_r == WINDOW_CNT_W'((1 << window_log) - 1));

  assign acc_x_nxt   = ((window_cnt_r == '0) ? '0 : acc_x_r) + WINDOW_SUM_W'(pwr_x_s3_r);
  assign acc_y_nxt   = ((window_cnt_r == '0) ? '0 : acc_y_r) + WINDOW_SUM_W'(pwr_y_s3_r);

  // beats before a window's last one that an entry also flags
  function automatic logic [BACK_W-1:0] window_back(input logic [WINDOW_LOG_W-1:0] window_log2);
    return (int'(window_log2) >= BACK_W) ? BACK_W'(HOLD_BEATS) : BACK_W'((1 << window_log2) - 1);
  endfunction

  function automatic orm_pwr_t window_mean(input window_sum_t total,
                                           input logic [WINDOW_LOG_W-1:0] shift);
    return PWR_W'(orm_round(orm_arith_t'(total), int'(shift)));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_cnt_r     <= '0;
      window_log_r     <= '0;
      window_end_s4_r  <= 1'b0;
      window_end_s5_r  <= 1'b0;
      window_back_s5_r <= '0;
      mean_x_r         <= '0;
      mean_y_r         <= '0;
    end else begin
      if (valid_s3_r) begin
        window_log_r <= window_log;
        window_cnt_r <= window_last ? '0 : window_cnt_r + 1'b1;
      end
      window_end_s4_r  <= valid_s3_r && window_last;
      window_end_s5_r  <= window_end_s4_r;
      window_back_s5_r <= window_end_s4_r ? window_back(total_log_r) : '0;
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

  logic [   PWR_W:0] leave_thr;
  logic              los_r;
  logic              los_nxt;
  logic              los_enter;
  logic [BACK_W-1:0] los_back;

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

  assign los_enter = los_nxt && !los_r;
  assign los_back  = los_enter ? window_back_s5_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      los_r <= 1'b0;
    end else begin
      los_r <= los_nxt;
    end
  end

  // ===========================================================================
  // Hold of HOLD_BEATS valid beats
  // ===========================================================================

  // The samples are written from stage 1 and read at stage 4, so the RAM also
  // covers the three beats that can sit between those stages.
  localparam int HOLD_WORDS = HOLD_BEATS + 4;
  localparam int HOLD_ADDR_W = $clog2(HOLD_WORDS);
  localparam int SAMPLES_W = 2 * $bits(orm_rx_vec_t);

  typedef logic [HOLD_ADDR_W-1:0] hold_addr_t;
  typedef logic [$clog2(HOLD_BEATS+1)-1:0] held_t;

  function automatic hold_addr_t hold_next(input hold_addr_t addr);
    return (addr == hold_addr_t'(HOLD_WORDS - 1)) ? '0 : addr + 1'b1;
  endfunction

  hold_addr_t                 wr_addr_r;
  hold_addr_t                 rd_addr_r;
  logic       [SAMPLES_W-1:0] rd_samples;
  held_t                      held_r;
  logic                       hold_full;

  // Beat n at stage 4 reads the word of beat n - HOLD_BEATS.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      rd_addr_r <= hold_addr_t'(HOLD_WORDS - HOLD_BEATS);
    end else begin
      if (valid_s1_r) begin
        wr_addr_r <= hold_next(wr_addr_r);
      end
      if (valid_s4_r) begin
        rd_addr_r <= hold_next(rd_addr_r);
      end
    end
  end

  orm_ram_1r1w #(
      .WORDS(HOLD_WORDS),
      .WIDTH(SAMPLES_W)
  ) u_hold (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (valid_s4_r),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(rd_samples),
      .i_wr_en  (valid_s1_r),
      .i_wr_addr(wr_addr_r),
      .i_wr_data({x_s1_r, y_s1_r})
  );

  // Flags of the last HOLD_BEATS beats past stage 5, index 0 the newest. A
  // beat at stage 5 marks the beats before it that its run or window flags.
  logic [HOLD_BEATS-1:0] los_line_r;
  logic [HOLD_BEATS-1:0] blank_line_r;
  logic [HOLD_BEATS-1:0] los_line;
  logic [HOLD_BEATS-1:0] blank_line;

  function automatic logic [HOLD_BEATS-1:0] back_mask(input logic [BACK_W-1:0] back);
    logic [HOLD_BEATS-1:0] mask;
    for (int k = 0; k < HOLD_BEATS; k++) begin
      mask[k] = (k < int'(back));
    end
    return mask;
  endfunction

  assign los_line   = los_line_r | back_mask(los_back);
  assign blank_line = blank_line_r | back_mask(blank_back_s5_r);
  assign hold_full  = (held_r == held_t'(HOLD_BEATS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      los_line_r   <= '0;
      blank_line_r <= '0;
      held_r       <= '0;
    end else if (valid_s5_r) begin
      los_line_r   <= {los_line[HOLD_BEATS-2:0], los_nxt};
      blank_line_r <= {blank_line[HOLD_BEATS-2:0], blank_s5_r};
      if (!hold_full) begin
        held_r <= held_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic        leave;
  logic        out_valid_r;
  orm_rx_vec_t out_x_r;
  orm_rx_vec_t out_y_r;
  logic        out_los_r;
  logic        out_blank_r;
  logic        out_los_event_r;
  logic        out_blank_event_r;

  assign leave = valid_s5_r && hold_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r       <= 1'b0;
      out_los_r         <= 1'b0;
      out_blank_r       <= 1'b0;
      out_los_event_r   <= 1'b0;
      out_blank_event_r <= 1'b0;
    end else begin
      out_valid_r       <= leave;
      out_los_event_r   <= leave && los_line[HOLD_BEATS-1] && !out_los_r;
      out_blank_event_r <= leave && blank_line[HOLD_BEATS-1] && !out_blank_r;
      if (leave) begin
        out_los_r   <= los_line[HOLD_BEATS-1];
        out_blank_r <= blank_line[HOLD_BEATS-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (leave) begin
      {out_x_r, out_y_r} <= rd_samples;
    end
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
  // darkness and window starts of the held beats, for the checks only
  logic                  dark_s4_r;
  logic                  dark_s5_r;
  logic                  first_s4_r;
  logic                  first_s5_r;
  logic [HOLD_BEATS-1:0] dark_line_r;
  logic [HOLD_BEATS-1:0] first_line_r;
  logic                  out_dark_r;
  logic [HOLD_BEATS-1:0] blank_mask;
  logic [HOLD_BEATS-1:0] los_mask;
  logic [HOLD_BEATS-1:0] inner_mask;

  always_ff @(posedge i_clk) begin
    dark_s4_r  <= dark;
    first_s4_r <= (window_cnt_r == '0);
    dark_s5_r  <= dark_s4_r;
    first_s5_r <= first_s4_r;
    if (valid_s5_r) begin
      dark_line_r  <= {dark_line_r[HOLD_BEATS-2:0], dark_s5_r};
      first_line_r <= {first_line_r[HOLD_BEATS-2:0], first_s5_r};
      out_dark_r   <= dark_line_r[HOLD_BEATS-1];
    end
  end

  assign blank_mask = back_mask(blank_back_s5_r);
  assign los_mask   = back_mask(los_back);
  assign inner_mask = los_mask >> 1;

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

  ap_blank_back_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_s5_r && blank_s5_r && held_r >= held_t'(blank_back_s5_r))
      |-> ((dark_line_r & blank_mask) == blank_mask))
  else $error("orm_in: blanking reached back past the start of its dark run");

  ap_blank_back_whole_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_s5_r && blank_s5_r && blank_back_s5_r != BACK_W'(HOLD_BEATS)
     && held_r > held_t'(blank_back_s5_r))
      |-> !dark_line_r[blank_back_s5_r])
  else $error("orm_in: blanking left the start of its dark run unmarked");

  ap_los_back_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_s5_r && los_enter && los_back != '0)
      |-> !first_s5_r && ((first_line_r & inner_mask) == '0))
  else $error("orm_in: loss of signal reached back into an earlier window");

  ap_los_back_whole_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_s5_r && los_enter && los_back != '0 && los_back != BACK_W'(HOLD_BEATS)
     && held_r >= held_t'(los_back))
      |-> first_line_r[los_back-1'b1])
  else $error("orm_in: loss of signal missed the start of a short window");

  ap_blank_out_dark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && o_blank) |-> out_dark_r)
  else $error("orm_in: blanked beat above the blanking threshold left the unit");

  ap_hold_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_s4_r |-> (rd_addr_r != wr_addr_r) || !valid_s1_r)
  else $error("orm_in: hold read and write met on one word");
`endif

endmodule
