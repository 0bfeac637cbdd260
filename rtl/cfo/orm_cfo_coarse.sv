// =============================================================================
// orm_cfo_coarse.sv : coarse offset from lag-1 and lag-8 preamble correlations
// =============================================================================

module orm_cfo_coarse
  import orm_pkg::*;
  import orm_cfo_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic                         i_pre,
    input  logic                         i_first,
    input  logic                         i_last,
    input  logic        [PRE_BEAT_W-1:0] i_beat,
    input  orm_rx_vec_t                  i_x,
    input  orm_rx_vec_t                  i_y,
    input  logic                         i_take,
    output logic                         o_valid,
    output orm_freq_t                    o_freq
);

  localparam int LAGS = 2;
  localparam int LAG_IDX_S = 0;
  localparam int LAG_IDX_L = 1;
  localparam int HIST_SYM = LAG_LONG;
  localparam int SEQ_SYM = HIST_SYM + SYM_PER_CLK;
  localparam int PRE_IDX_W = $clog2(PRE_SYM);
  localparam int ZPROD_W = 2 * RX_W + 1;  // one conj product component
  localparam int Z_W = ZPROD_W + 1;  // summed over polarizations
  localparam int TERM_W = Z_W + WEIGHT_W + 1;
  localparam int BEAT_SUM_W = TERM_W + $clog2(SYM_PER_CLK);
  localparam int MAX_SHIFT = CORR_W - ANGLE_IN_W;
  localparam int SHIFT_W = $clog2(MAX_SHIFT + 1);
  localparam int LAG_OF[LAGS] = '{LAG_SHORT, LAG_LONG};

  typedef logic [PRE_SYM-1:0][$bits(orm_pre_weight_t)-1:0] weight_table_t;

  function automatic weight_table_t weight_table(input int lag);
    weight_table_t table_bits;
    for (int n = 0; n < PRE_SYM; n++) begin
      table_bits[n] = orm_pre_weight(lag, n);
    end
    return table_bits;
  endfunction

  localparam weight_table_t WEIGHTS_S = weight_table(LAG_SHORT);
  localparam weight_table_t WEIGHTS_L = weight_table(LAG_LONG);

  typedef struct packed {
    logic signed [Z_W-1:0] re;
    logic signed [Z_W-1:0] im;
  } z_t;

  typedef struct packed {
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
  } term_t;

  typedef struct packed {
    logic signed [BEAT_SUM_W-1:0] re;
    logic signed [BEAT_SUM_W-1:0] im;
  } beat_sum_t;

  typedef struct packed {
    orm_corr_t re;
    orm_corr_t im;
  } corr_t;

  typedef struct packed {
    logic pre;
    logic first;
    logic last;
    logic take;
  } flags_t;

  function automatic z_t conj_product(input orm_rx_smp_t a, input orm_rx_smp_t b);
    z_t result;
    result.re = Z_W'(ZPROD_W'(a.re) * ZPROD_W'(b.re) + ZPROD_W'(a.im) * ZPROD_W'(b.im));
    result.im = Z_W'(ZPROD_W'(a.im) * ZPROD_W'(b.re) - ZPROD_W'(a.re) * ZPROD_W'(b.im));
    return result;
  endfunction

  function automatic term_t weigh(input z_t z, input orm_pre_weight_t weight);
    term_t result;
    result.re = TERM_W'(z.re) * TERM_W'(weight.re) - TERM_W'(z.im) * TERM_W'(weight.im);
    result.im = TERM_W'(z.re) * TERM_W'(weight.im) + TERM_W'(z.im) * TERM_W'(weight.re);
    return result;
  endfunction

  // ===========================================================================
  // Centre samples and history
  // ===========================================================================

  orm_rx_smp_t seq_x[SEQ_SYM];
  orm_rx_smp_t seq_y[SEQ_SYM];
  orm_rx_smp_t hist_x_r[HIST_SYM];
  orm_rx_smp_t hist_y_r[HIST_SYM];

  always_comb begin
    for (int sym = 0; sym < HIST_SYM; sym++) begin
      seq_x[sym] = hist_x_r[sym];
      seq_y[sym] = hist_y_r[sym];
    end
    for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
      seq_x[HIST_SYM+sym] = i_x[2*sym];
      seq_y[HIST_SYM+sym] = i_y[2*sym];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int sym = 0; sym < HIST_SYM; sym++) begin
        hist_x_r[sym] <= seq_x[SYM_PER_CLK+sym];
        hist_y_r[sym] <= seq_y[SYM_PER_CLK+sym];
      end
    end
  end

  // ===========================================================================
  // Lag products and weights
  // ===========================================================================

  z_t              z_r     [LAGS][SYM_PER_CLK];
  orm_pre_weight_t weight_r[LAGS][SYM_PER_CLK];
  always_ff @(posedge i_clk) begin
    for (int lag = 0; lag < LAGS; lag++) begin
      for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
        logic [PRE_IDX_W-1:0] n;
        z_t                   sum_x;
        z_t                   sum_y;
        n     = PRE_IDX_W'(i_beat * SYM_PER_CLK + sym);
        sum_x = conj_product(seq_x[HIST_SYM+sym], seq_x[HIST_SYM+sym-LAG_OF[lag]]);
        sum_y = conj_product(seq_y[HIST_SYM+sym], seq_y[HIST_SYM+sym-LAG_OF[lag]]);
        z_r[lag][sym].re   <= sum_x.re + sum_y.re;
        z_r[lag][sym].im   <= sum_x.im + sum_y.im;
        weight_r[lag][sym] <= (lag == LAG_IDX_S) ? WEIGHTS_S[n] : WEIGHTS_L[n];
      end
    end
  end

  // ===========================================================================
  // Weighted terms, beat sums and preamble sums
  // ===========================================================================

  term_t     term_r    [LAGS] [SYM_PER_CLK];
  beat_sum_t beat_sum_r[LAGS];
  corr_t     corr_r    [LAGS];

  always_ff @(posedge i_clk) begin
    for (int lag = 0; lag < LAGS; lag++) begin
      for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
        // A zero weight marks a symbol without a partner in this preamble,
        // whose product may hold a sample from before it.
        term_r[lag][sym] <= (weight_r[lag][sym] == '0) ? '0 : weigh(
            z_r[lag][sym], weight_r[lag][sym]
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lag = 0; lag < LAGS; lag++) begin
      beat_sum_t sum;
      sum = '0;
      for (int sym = 0; sym < SYM_PER_CLK; sym++) begin
        sum.re = sum.re + BEAT_SUM_W'(term_r[lag][sym].re);
        sum.im = sum.im + BEAT_SUM_W'(term_r[lag][sym].im);
      end
      beat_sum_r[lag] <= sum;
    end
  end

  // flags ride along: products, terms, beat sums
  localparam int FLAG_STAGES = 3;

  flags_t flags_r  [FLAG_STAGES];
  flags_t flags_in;

  assign flags_in = '{
          pre: i_valid && i_pre,
          first: i_first,
          last: i_last,
          take: i_valid && i_take
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < FLAG_STAGES; stage++) begin
        flags_r[stage] <= '0;
      end
    end else begin
      flags_r[0] <= flags_in;
      for (int stage = 1; stage < FLAG_STAGES; stage++) begin
        flags_r[stage] <= flags_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (flags_r[FLAG_STAGES-1].pre) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        if (flags_r[FLAG_STAGES-1].first) begin
          corr_r[lag].re <= CORR_W'(beat_sum_r[lag].re);
          corr_r[lag].im <= CORR_W'(beat_sum_r[lag].im);
        end else begin
          corr_r[lag].re <= corr_r[lag].re + CORR_W'(beat_sum_r[lag].re);
          corr_r[lag].im <= corr_r[lag].im + CORR_W'(beat_sum_r[lag].im);
        end
      end
    end
  end

  logic corr_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_done_r <= 1'b0;
    end else begin
      corr_done_r <= flags_r[FLAG_STAGES-1].pre && flags_r[FLAG_STAGES-1].last &&
          flags_r[FLAG_STAGES-1].take;
    end
  end

  // ===========================================================================
  // Scaling to the angle input
  // ===========================================================================

  function automatic logic fits(input orm_corr_t value, input int shift);
    orm_corr_t shifted;
    shifted = value >>> shift;
    return (shifted >= -(CORR_W'(1) <<< (ANGLE_IN_W - 1))) &&
        (shifted < (CORR_W'(1) <<< (ANGLE_IN_W - 1)));
  endfunction

  logic signed [ANGLE_IN_W-1:0] angle_re_r    [LAGS];
  logic signed [ANGLE_IN_W-1:0] angle_im_r    [LAGS];
  logic                         angle_valid_r;

  always_ff @(posedge i_clk) begin
    for (int lag = 0; lag < LAGS; lag++) begin
      logic [SHIFT_W-1:0] shift;
      shift = SHIFT_W'(MAX_SHIFT);
      for (int candidate = MAX_SHIFT; candidate >= 0; candidate--) begin
        if (fits(corr_r[lag].re, candidate) && fits(corr_r[lag].im, candidate)) begin
          shift = SHIFT_W'(candidate);
        end
      end
      angle_re_r[lag] <= ANGLE_IN_W'(corr_r[lag].re >>> shift);
      angle_im_r[lag] <= ANGLE_IN_W'(corr_r[lag].im >>> shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angle_valid_r <= 1'b0;
    end else begin
      angle_valid_r <= corr_done_r;
    end
  end

  // ===========================================================================
  // Angles
  // ===========================================================================

  logic [LAGS-1:0] angle_done;
  logic [PHASE_W-1:0] angle[LAGS];

  for (genvar lag = 0; lag < LAGS; lag++) begin : g_angle
    logic signed [ANGLE_IN_W+1:0] unused_x;
    logic signed [ANGLE_IN_W+1:0] unused_y;

    orm_cordic #(
        .ROTATE (1'b0),
        .IN_W   (ANGLE_IN_W),
        .PHASE_W(PHASE_W),
        .STEPS  (ANGLE_STEPS),
        .GUARD  (ANGLE_GUARD)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(angle_valid_r),
        .i_x    (angle_re_r[lag]),
        .i_y    (angle_im_r[lag]),
        .i_phase('0),
        .o_valid(angle_done[lag]),
        .o_x    (unused_x),
        .o_y    (unused_y),
        .o_phase(angle[lag])
    );
  end

  // ===========================================================================
  // Frequency from the two angles
  // ===========================================================================

  logic signed [PHASE_W-1:0] short_angle;
  logic signed [PHASE_W-1:0] long_residual;
  logic signed [OMEGA_W-1:0] omega;
  orm_freq_t                 freq_r;
  logic                      freq_valid_r;

  assign short_angle   = signed'(angle[LAG_IDX_S]);
  assign long_residual = signed'(angle[LAG_IDX_L] - (angle[LAG_IDX_S] << LAG_RATIO_LOG));
  assign omega         = (OMEGA_W'(short_angle) <<< LAG_RATIO_LOG) + OMEGA_W'(long_residual);

  always_ff @(posedge i_clk) begin
    if (angle_done[LAG_IDX_S]) begin
      freq_r <= FREQ_W'(omega) <<< OMEGA_SHIFT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_valid_r <= 1'b0;
    end else begin
      freq_valid_r <= angle_done[LAG_IDX_S];
    end
  end

  assign o_valid = freq_valid_r;
  assign o_freq  = freq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_angles_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_done[LAG_IDX_S] == angle_done[LAG_IDX_L])
  else $error("orm_cfo_coarse: lag angles out of step");

  ap_take_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_take |-> i_pre && i_last)
  else $error("orm_cfo_coarse: estimate requested away from a preamble's last beat");
`endif

endmodule
