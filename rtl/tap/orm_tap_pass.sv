// =============================================================================
// orm_tap_pass.sv : one LMS pass over the rotated preamble capture
// =============================================================================

module orm_tap_pass
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_meq_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_start,
    input  orm_freq_t                      i_df,
    input  orm_tap_set_t                   i_taps,
    input  orm_dim_taps_t                  i_target,
    input  orm_tap_bank_t                  i_bank,
    // capture read port
    output logic                           o_cap_rd_en,
    output logic          [CAP_ADDR_W-1:0] o_cap_rd_addr,
    input  logic          [CAP_WORD_W-1:0] i_cap_rd_data,
    // result
    output logic                           o_busy,
    output logic                           o_done,
    output logic          [     MSE_W-1:0] o_mse,
    output orm_tap_norm_t                  o_norm,
    output orm_tap_set_t                   o_taps
);

  localparam int SEL_W = $clog2(PAIRS_PER_CAP);
  localparam int SYM_OFFSET = FIR_HEAD / 2;  // pair c brings sample 2m + 5 of m = c - 2
  localparam int FIRST_PAIR = ACQ_SYM_FIRST + SYM_OFFSET;
  localparam int WIN_DELAY = FIR_LATENCY + 2;  // window load to the gradient products
  localparam int FLAG_STAGES = WIN_DELAY + 1;  // window load to the accumulators
  localparam int TRIPLE_W = TGT_W + 2;
  localparam int PROD_W = ERR_W + DROT_W;
  localparam int SQ_W = 2 * ERR_W;

  typedef orm_drot_smp_t [NUM_POL-1:0][SMP_PER_CLK-1:0] cap_word_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // ===========================================================================
  // Pair counter and rotation phase
  // ===========================================================================

  logic                        busy_r;
  logic           [PAIR_W-1:0] pair_r;
  orm_phase_acc_t              psi_r;
  orm_freq_t                   df_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (busy_r && pair_r == PAIR_W'(PAIRS - 1)) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      pair_r <= '0;
      psi_r  <= '0;
      df_r   <= i_df;
    end else if (busy_r) begin
      pair_r <= pair_r + 1'b1;
      psi_r  <= psi_r + (NCO_W'(df_r) << 1);
    end
  end

  assign o_cap_rd_en   = busy_r;
  assign o_cap_rd_addr = CAP_ADDR_W'(pair_r >> SEL_W);

  // ===========================================================================
  // Table indices and sample select
  // ===========================================================================

  localparam orm_phase_acc_t IDX_HALF = orm_phase_acc_t'(1) << (NCO_W - NCO_IDX_W - 1);

  logic                      valid_a_r;
  logic         [PAIR_W-1:0] pair_a_r;
  logic         [ SEL_W-1:0] sel_a_r;
  orm_nco_idx_t              idx_a_r   [2];

  always_ff @(posedge i_clk) begin
    pair_a_r   <= pair_r;
    sel_a_r    <= pair_r[SEL_W-1:0];
    idx_a_r[0] <= NCO_IDX_W'((psi_r + IDX_HALF) >> (NCO_W - NCO_IDX_W));
    idx_a_r[1] <= NCO_IDX_W'((psi_r + NCO_W'(df_r) + IDX_HALF) >> (NCO_W - NCO_IDX_W));
  end

  cap_word_t                  cap_word;
  logic                       valid_b_r;
  logic          [PAIR_W-1:0] pair_b_r;
  orm_drot_smp_t              smp_b_r   [NUM_POL][2];

  assign cap_word = cap_word_t'(i_cap_rd_data);

  always_ff @(posedge i_clk) begin
    pair_b_r <= pair_a_r;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int half = 0; half < 2; half++) begin
        smp_b_r[pol][half] <= cap_word[pol][2*sel_a_r+half];
      end
    end
  end

  // ===========================================================================
  // Rotation by the frequency correction
  // ===========================================================================

  orm_drot_smp_t rot_d[NUM_POL][2];

  for (genvar half = 0; half < 2; half++) begin : g_half
    orm_trig_t half_sin;
    orm_trig_t half_cos;

    orm_cfo_sincos u_sincos (
        .i_clk(i_clk),
        .i_idx(idx_a_r[half]),
        .o_sin(half_sin),
        .o_cos(half_cos)
    );

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
      orm_cfo_rot #(
          .IN_W (DROT_W),
          .SHIFT(NCO_SIN_FRAC)
      ) u_rot (
          .i_clk(i_clk),
          .i_re (smp_b_r[pol][half].re),
          .i_im (smp_b_r[pol][half].im),
          .i_sin(half_sin),
          .i_cos(half_cos),
          .o_smp(rot_d[pol][half])
      );
    end
  end

  logic              valid_c_r;
  logic              valid_d_r;
  logic              valid_e_r;
  logic [PAIR_W-1:0] pair_c_r;
  logic [PAIR_W-1:0] pair_d_r;

  always_ff @(posedge i_clk) begin
    pair_c_r <= pair_b_r;
    pair_d_r <= pair_c_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_a_r <= 1'b0;
      valid_b_r <= 1'b0;
      valid_c_r <= 1'b0;
      valid_d_r <= 1'b0;
    end else begin
      valid_a_r <= busy_r;
      valid_b_r <= valid_a_r;
      valid_c_r <= valid_b_r;
      valid_d_r <= valid_c_r;
    end
  end

  // ===========================================================================
  // Capture power and its reciprocal
  // ===========================================================================

  localparam int SMP_SQ_W = 2 * DROT_W;

  localparam int SQUARES = NUM_POL * 2 * 2;

  logic          [   SMP_SQ_W-1:0] square_r      [SQUARES];
  logic          [    POWER_W-1:0] power_r;
  logic          [    POWER_W-1:0] power_clamped;
  logic                            power_last_r;
  logic                            power_done_r;
  logic                            recip_valid;
  logic          [    RECIP_W-1:0] recip_mant;
  logic          [RECIP_EXP_W-1:0] recip_exp;
  logic                            recip_zero;
  orm_tap_norm_t                   norm;

  // squares of the four rotated samples of a pair
  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int half = 0; half < 2; half++) begin
        square_r[4*pol+2*half] <= SMP_SQ_W'(SMP_SQ_W'(signed'(rot_d[pol][half].re)) *
                                            SMP_SQ_W'(signed'(rot_d[pol][half].re)));
        square_r[4*pol+2*half+1] <= SMP_SQ_W'(SMP_SQ_W'(signed'(rot_d[pol][half].im)) *
                                              SMP_SQ_W'(signed'(rot_d[pol][half].im)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      power_r <= '0;
    end else if (valid_e_r) begin
      logic [POWER_W-1:0] sum;
      sum = power_r;
      for (int index = 0; index < SQUARES; index++) begin
        sum = sum + POWER_W'(square_r[index]);
      end
      power_r <= sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_e_r    <= 1'b0;
      power_last_r <= 1'b0;
      power_done_r <= 1'b0;
    end else begin
      valid_e_r    <= valid_d_r;
      power_last_r <= valid_e_r && !valid_d_r;
      power_done_r <= power_last_r;
    end
  end

  assign power_clamped = (power_r < POWER_W'(POWER_MIN)) ? POWER_W'(POWER_MIN) : power_r;

  orm_recip #(
      .IN_W      (POWER_W),
      .MANT_W    (RECIP_W),
      .TABLE_BITS(8),
      .STEPS     (1)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(power_done_r),
      .i_value(power_clamped),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_exp  (recip_exp),
      .o_zero (recip_zero)
  );

  // The reciprocal holds its result until the next pass, so it is read in place.
  assign norm = '{mant: recip_mant, exp: recip_exp};

  // ===========================================================================
  // Sample window
  // ===========================================================================

  // index k holds sample 2m + 5 - k of the symbol that the newest pair completes
  orm_fir_in_t [NUM_POL-1:0] win_r;
  orm_fir_in_t [NUM_POL-1:0] win_nxt;
  logic                      sym_load;
  logic                      sym_last;
  logic        [ PAIR_W-1:0] sym_index;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      win_nxt[pol][0] = rot_d[pol][1];
      win_nxt[pol][1] = rot_d[pol][0];
      for (int tap = 2; tap < FIR_TAPS; tap++) begin
        win_nxt[pol][tap] = win_r[pol][tap-2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_d_r) begin
      win_r <= win_nxt;
    end
  end

  assign sym_load  = valid_d_r && pair_d_r >= PAIR_W'(FIRST_PAIR);
  assign sym_last  = pair_d_r == PAIR_W'(ACQ_SYM_LAST + SYM_OFFSET);
  assign sym_index = pair_d_r - PAIR_W'(SYM_OFFSET);

  // ===========================================================================
  // Equalizer output and training target
  // ===========================================================================

  orm_sym_t y[NUM_POL];

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_fir
    orm_meq_fir u_fir (
        .i_clk (i_clk),
        .i_load(sym_load),
        .i_x   (win_nxt),
        .i_h   (i_taps[pol]),
        .o_y   (y[pol])
    );
  end

  // three times each training tap, as the corners sit at +-3
  logic signed [TRIPLE_W-1:0] triple[NUM_DIM][TGT_TAPS];

  always_comb begin
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int tap = 0; tap < TGT_TAPS; tap++) begin
        triple[dim][tap] = 3 * TRIPLE_W'(signed'(i_target[dim][tap]));
      end
    end
  end

  orm_cerr_t target[NUM_POL];

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      target[pol] = '0;
      for (int tap = 0; tap < TGT_TAPS; tap++) begin
        orm_corner_t                 corner;
        logic        [   PAIR_W-1:0] symbol;
        logic        [2*PRE_SYM-1:0] table_bits;
        symbol = sym_index - PAIR_W'(tap);
        table_bits = (pol == POL_X) ? PRE_TABLE_X : PRE_TABLE_Y;
        corner = orm_corner_t'({table_bits[{symbol, 1'b1}], table_bits[{symbol, 1'b0}]});
        target[pol].re = corner.i_neg ? target[pol].re - ERR_W'(triple[2*pol][tap]) :
            target[pol].re + ERR_W'(triple[2*pol][tap]);
        target[pol].im = corner.q_neg ? target[pol].im - ERR_W'(triple[2*pol+1][tap]) :
            target[pol].im + ERR_W'(triple[2*pol+1][tap]);
      end
    end
  end

  orm_cerr_t                 target_d_r[FIR_LATENCY + 1] [NUM_POL];
  orm_fir_in_t [NUM_POL-1:0] win_d_r   [      WIN_DELAY];

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      target_d_r[0][pol] <= target[pol];
      for (int stage = 1; stage <= FIR_LATENCY; stage++) begin
        target_d_r[stage][pol] <= target_d_r[stage-1][pol];
      end
    end
    win_d_r[0] <= win_nxt;
    for (int stage = 1; stage < WIN_DELAY; stage++) begin
      win_d_r[stage] <= win_d_r[stage-1];
    end
  end

  // ===========================================================================
  // Error
  // ===========================================================================

  orm_cerr_t err_r[NUM_POL];

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      err_r[pol].re <= target_d_r[FIR_LATENCY][pol].re - (ERR_W'(y[pol].re) <<< 1);
      err_r[pol].im <= target_d_r[FIR_LATENCY][pol].im - (ERR_W'(y[pol].im) <<< 1);
    end
  end

  // ===========================================================================
  // Gradient products and squares
  // ===========================================================================

  prod_t                  rr_r[NUM_POL][NUM_POL] [FIR_TAPS];
  prod_t                  ii_r[NUM_POL][NUM_POL] [FIR_TAPS];
  prod_t                  ir_r[NUM_POL][NUM_POL] [FIR_TAPS];
  prod_t                  ri_r[NUM_POL][NUM_POL] [FIR_TAPS];
  logic signed [SQ_W-1:0] sq_r[NUM_POL][      2];

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          orm_drot_smp_t x;
          x = win_d_r[WIN_DELAY-1][in_pol][tap];
          rr_r[pol][in_pol][tap] <= PROD_W'(err_r[pol].re) * PROD_W'(x.re);
          ii_r[pol][in_pol][tap] <= PROD_W'(err_r[pol].im) * PROD_W'(x.im);
          ir_r[pol][in_pol][tap] <= PROD_W'(err_r[pol].im) * PROD_W'(x.re);
          ri_r[pol][in_pol][tap] <= PROD_W'(err_r[pol].re) * PROD_W'(x.im);
        end
      end
      sq_r[pol][0] <= SQ_W'(err_r[pol].re) * SQ_W'(err_r[pol].re);
      sq_r[pol][1] <= SQ_W'(err_r[pol].im) * SQ_W'(err_r[pol].im);
    end
  end

  // ===========================================================================
  // Accumulation
  // ===========================================================================

  logic          [FLAG_STAGES-1:0] sym_flag_r;
  logic          [FLAG_STAGES-1:0] last_flag_r;
  logic                            accumulate;
  orm_grad_set_t                   grad_r;
  logic          [   SQ_SUM_W-1:0] sq_sum_r;
  logic                            sums_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sym_flag_r  <= '0;
      last_flag_r <= '0;
      sums_done_r <= 1'b0;
    end else begin
      sym_flag_r  <= {sym_flag_r[FLAG_STAGES-2:0], sym_load};
      last_flag_r <= {last_flag_r[FLAG_STAGES-2:0], sym_load && sym_last};
      sums_done_r <= last_flag_r[FLAG_STAGES-1];
    end
  end

  assign accumulate = sym_flag_r[FLAG_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      grad_r   <= '0;
      sq_sum_r <= '0;
    end else if (accumulate) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
          for (int tap = 0; tap < FIR_TAPS; tap++) begin
            grad_r[pol][in_pol][tap].re <= grad_r[pol][in_pol][tap].re +
                GRAD_W'(rr_r[pol][in_pol][tap]) + GRAD_W'(ii_r[pol][in_pol][tap]);
            grad_r[pol][in_pol][tap].im <= grad_r[pol][in_pol][tap].im +
                GRAD_W'(ir_r[pol][in_pol][tap]) - GRAD_W'(ri_r[pol][in_pol][tap]);
          end
        end
      end
      sq_sum_r <= sq_sum_r + SQ_SUM_W'(sq_r[0][0]) + SQ_SUM_W'(sq_r[0][1]) +
          SQ_SUM_W'(sq_r[1][0]) + SQ_SUM_W'(sq_r[1][1]);
    end
  end

  // ===========================================================================
  // Tap update and error power
  // ===========================================================================

  // A step beyond DELTA_W bits saturates the tap either way, so it is
  // clamped before the last add to keep that add short.
  localparam int DELTA_W = TAP_W + 2;
  localparam int LEAK_SUM_W = TAP_W + 1;

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [LEAK_SUM_W-1:0] leak_sum_t;

  logic           [MU_SHIFT_W-1:0] mu_shift_r;
  orm_norm_prod_t                  prod_re_r    [NUM_POL][NUM_POL][FIR_TAPS];
  orm_norm_prod_t                  prod_im_r    [NUM_POL][NUM_POL][FIR_TAPS];
  orm_tap_set_t                    leak_r;
  delta_t                          delta_re_r   [NUM_POL][NUM_POL][FIR_TAPS];
  delta_t                          delta_im_r   [NUM_POL][NUM_POL][FIR_TAPS];
  logic                            prod_done_r;
  logic                            delta_done_r;
  orm_tap_set_t                    taps_r;
  logic           [     MSE_W-1:0] mse_r;
  logic                            done_r;

  localparam leak_sum_t LEAK_HALF = leak_sum_t'(1) <<< (ACQ_LEAK - 1);

  function automatic orm_tap_t acq_leak_of(input orm_tap_t value);
    orm_tap_t leak;
    leak.re = TAP_W'((leak_sum_t'(value.re) + LEAK_HALF) >>> ACQ_LEAK);
    leak.im = TAP_W'((leak_sum_t'(value.im) + LEAK_HALF) >>> ACQ_LEAK);
    return leak;
  endfunction

  localparam int MSE_SUM_W = SQ_SUM_W + 1;
  localparam int MSE_ROUND_W = MSE_SUM_W - MSE_SHIFT;

  function automatic logic [MSE_W-1:0] mse_of(input logic [SQ_SUM_W-1:0] sum);
    logic [  MSE_SUM_W-1:0] rounded;
    logic [MSE_ROUND_W-1:0] quotient;
    rounded  = MSE_SUM_W'(sum) + (MSE_SUM_W'(1) << (MSE_SHIFT - 1));
    quotient = MSE_ROUND_W'(rounded >> MSE_SHIFT);
    return (quotient > MSE_ROUND_W'({MSE_W{1'b1}})) ? '1 : MSE_W'(quotient);
  endfunction

  // normalized step and leak
  always_ff @(posedge i_clk) begin
    mu_shift_r <= MU_SHIFT_W'(i_bank.mu_acq_log2) + MU_SHIFT_W'(norm.exp) - 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          prod_re_r[pol][in_pol][tap] <= NORM_W'(grad_r[pol][in_pol][tap].re) *
              signed'(NORM_W'(norm.mant));
          prod_im_r[pol][in_pol][tap] <= NORM_W'(grad_r[pol][in_pol][tap].im) *
              signed'(NORM_W'(norm.mant));
          leak_r[pol][in_pol][tap] <= acq_leak_of(i_taps[pol][in_pol][tap]);
        end
      end
    end
  end

  // step shift
  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          delta_re_r[pol][in_pol][tap] <= DELTA_W'(orm_tap_step(
              prod_re_r[pol][in_pol][tap], mu_shift_r, DELTA_W
          ));
          delta_im_r[pol][in_pol][tap] <= DELTA_W'(orm_tap_step(
              prod_im_r[pol][in_pol][tap], mu_shift_r, DELTA_W
          ));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          taps_r[pol][in_pol][tap].re <= TAP_W'(orm_tap_add3(
              TAP_WIDE_W'(i_taps[pol][in_pol][tap].re),
              TAP_WIDE_W'(leak_r[pol][in_pol][tap].re),
              TAP_WIDE_W'(delta_re_r[pol][in_pol][tap]),
              TAP_W
          ));
          taps_r[pol][in_pol][tap].im <= TAP_W'(orm_tap_add3(
              TAP_WIDE_W'(i_taps[pol][in_pol][tap].im),
              TAP_WIDE_W'(leak_r[pol][in_pol][tap].im),
              TAP_WIDE_W'(delta_im_r[pol][in_pol][tap]),
              TAP_W
          ));
        end
      end
    end
    mse_r <= mse_of(sq_sum_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prod_done_r  <= 1'b0;
      delta_done_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      prod_done_r  <= sums_done_r;
      delta_done_r <= prod_done_r;
      done_r       <= delta_done_r;
    end
  end

  // the pass count, threshold and target choice belong to the control
  logic unused_bank;
  assign unused_bank = ^{i_bank.acq_max_pass, i_bank.acq_mse_thr, i_bank.train_three_tap,
                         i_bank.train_h, i_bank.tgt_ls_mode, i_bank.tgt_three_tap, i_bank.tgt_h,
                         recip_zero};

  assign o_busy = busy_r || valid_d_r || valid_e_r || |sym_flag_r || sums_done_r ||
      prod_done_r || delta_done_r;
  assign o_done = done_r;
  assign o_mse = mse_r;
  assign o_norm = norm;
  assign o_taps = taps_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy && !done_r)
  else $error("orm_tap_pass: pass started while one is running");

  // the reciprocal must be back before the gradient is complete
  ap_norm_before_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) sums_done_r |-> recip_valid)
  else $error("orm_tap_pass: power reciprocal later than the gradient");
`endif

endmodule
