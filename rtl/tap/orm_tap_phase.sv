// =============================================================================
// orm_tap_phase.sv : centre taps turned to each polarization's phase
// =============================================================================

module orm_tap_phase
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
    input  orm_dim_taps_t                  i_target,
    // capture read port
    output logic                           o_cap_rd_en,
    output logic          [CAP_ADDR_W-1:0] o_cap_rd_addr,
    input  logic          [CAP_WORD_W-1:0] i_cap_rd_data,
    // result
    output logic                           o_busy,
    output logic                           o_done,
    output orm_tap_t      [   NUM_POL-1:0] o_centre
);

  localparam int LANES = PHASE_LANES;
  localparam int GROUPS = PAIRS / LANES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int FIRST_GROUP = ACQ_SYM_FIRST / LANES;
  localparam int LAST_GROUP = ACQ_SYM_LAST / LANES;
  localparam int WORD_SHIFT = $clog2(SYM_PER_CLK);
  localparam int TRIPLE_W = TGT_W + 2;
  localparam int PROD_W = PHASE_SUM_W + TRIPLE_W;
  localparam int ANGLE_LAT = PHASE_STEPS + 2;
  // reads, rotation and sums, tap products, scaling, CORDIC, table
  localparam int LATENCY = (LAST_GROUP - FIRST_GROUP + 1) + 5 + 4 + 1 + ANGLE_LAT + 1;
  localparam int MAX_SHIFT = PHASE_CORR_W - PHASE_IN_W;
  localparam int SHIFT_W = $clog2(MAX_SHIFT + 1);
  localparam orm_phase_acc_t IDX_HALF = orm_phase_acc_t'(1) << (NCO_W - NCO_IDX_W - 1);

  typedef orm_drot_smp_t [NUM_POL-1:0][SMP_PER_CLK-1:0] cap_word_t;
  typedef logic signed [PHASE_SUM_W-1:0] sign_sum_t;
  typedef logic signed [PHASE_CORR_W-1:0] corr_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // sign sums of one polarization and target tap
  typedef struct packed {
    sign_sum_t re_re;  // i sign times x.re
    sign_sum_t im_im;  // q sign times x.im
    sign_sum_t im_re;  // q sign times x.re
    sign_sum_t re_im;  // i sign times x.im
  } sign_sums_t;

  // the same four terms times the target tap
  typedef struct packed {
    prod_t re_re;
    prod_t im_im;
    prod_t im_re;
    prod_t re_im;
  } tap_prods_t;

  // ===========================================================================
  // Group counter and rotation phase
  // ===========================================================================

  logic                         busy_r;
  logic           [GROUP_W-1:0] group_r;
  orm_phase_acc_t               psi_r;
  orm_phase_acc_t               step_r;
  orm_phase_acc_t               lane_off_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (busy_r && group_r == GROUP_W'(LAST_GROUP)) begin
      busy_r <= 1'b0;
    end
  end

  // psi carries the half index step, so an index is a plain shift
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      group_r <= GROUP_W'(FIRST_GROUP);
      psi_r   <= orm_phase_acc_t'(i_df) * orm_phase_acc_t'(2 * FIRST_GROUP * LANES) + IDX_HALF;
      step_r  <= orm_phase_acc_t'(i_df) << $clog2(2 * LANES);
      for (int lane = 0; lane < LANES; lane++) begin
        lane_off_r[lane] <= orm_phase_acc_t'(i_df) * orm_phase_acc_t'(2 * lane);
      end
    end else if (busy_r) begin
      group_r <= group_r + 1'b1;
      psi_r   <= psi_r + step_r;
    end
  end

  assign o_cap_rd_en   = busy_r;
  assign o_cap_rd_addr = CAP_ADDR_W'((int'(group_r) * LANES) >> WORD_SHIFT);

  // ===========================================================================
  // Table indices and sample select
  // ===========================================================================

  logic                        valid_a_r;
  logic                        valid_b_r;
  logic                        valid_c_r;
  logic                        valid_d_r;
  logic          [GROUP_W-1:0] group_a_r;
  logic          [GROUP_W-1:0] group_b_r;
  logic          [GROUP_W-1:0] group_c_r;
  logic          [GROUP_W-1:0] group_d_r;
  orm_nco_idx_t                idx_a_r   [  LANES];
  orm_drot_smp_t               smp_b_r   [NUM_POL] [LANES];
  cap_word_t                   cap_word;

  assign cap_word = cap_word_t'(i_cap_rd_data);

  always_ff @(posedge i_clk) begin
    group_a_r <= group_r;
    group_b_r <= group_a_r;
    group_c_r <= group_b_r;
    group_d_r <= group_c_r;
    for (int lane = 0; lane < LANES; lane++) begin
      idx_a_r[lane] <= NCO_IDX_W'((psi_r + lane_off_r[lane]) >> (NCO_W - NCO_IDX_W));
    end
  end

  // the even sample of each pair meets the centre tap
  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int pair;
        pair = (int'(group_a_r) * LANES + lane) % SYM_PER_CLK;
        smp_b_r[pol][lane] <= cap_word[pol][2*pair];
      end
    end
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
  // Rotation by the frequency correction
  // ===========================================================================

  orm_drot_smp_t rot_d[NUM_POL][LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    orm_trig_t lane_sin;
    orm_trig_t lane_cos;

    orm_cfo_sincos u_sincos (
        .i_clk(i_clk),
        .i_idx(idx_a_r[lane]),
        .o_sin(lane_sin),
        .o_cos(lane_cos)
    );

    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
      orm_cfo_rot #(
          .IN_W (DROT_W),
          .SHIFT(NCO_SIN_FRAC)
      ) u_rot (
          .i_clk(i_clk),
          .i_re (smp_b_r[pol][lane].re),
          .i_im (smp_b_r[pol][lane].im),
          .i_sin(lane_sin),
          .i_cos(lane_cos),
          .o_smp(rot_d[pol][lane])
      );
    end
  end

  // ===========================================================================
  // Sign sums
  // ===========================================================================

  // The training value is 3 g times the corner signs, so the samples are
  // summed by sign first and multiplied by the target taps once at the end.
  sign_sums_t sums_r      [NUM_POL][TGT_TAPS];
  logic       sums_done_r;

  function automatic sign_sum_t signed_term(input logic negate,
                                            input logic signed [DROT_W-1:0] value);
    return negate ? -PHASE_SUM_W'(value) : PHASE_SUM_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sums_r <= '{default: '0};
    end else if (valid_d_r) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int tap = 0; tap < TGT_TAPS; tap++) begin
          sign_sums_t next;
          next = sums_r[pol][tap];
          for (int lane = 0; lane < LANES; lane++) begin
            int          symbol;
            orm_corner_t corner;
            symbol = int'(group_d_r) * LANES + lane;
            if (symbol >= ACQ_SYM_FIRST && symbol <= ACQ_SYM_LAST) begin
              corner     = orm_pre_corner(pol, symbol - tap);
              next.re_re = next.re_re + signed_term(corner.i_neg, rot_d[pol][lane].re);
              next.im_im = next.im_im + signed_term(corner.q_neg, rot_d[pol][lane].im);
              next.im_re = next.im_re + signed_term(corner.q_neg, rot_d[pol][lane].re);
              next.re_im = next.re_im + signed_term(corner.i_neg, rot_d[pol][lane].im);
            end
          end
          sums_r[pol][tap] <= next;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sums_done_r <= 1'b0;
    end else begin
      sums_done_r <= valid_d_r && group_d_r == GROUP_W'(LAST_GROUP);
    end
  end

  // ===========================================================================
  // Correlation of each polarization, one target tap a clock
  // ===========================================================================

  logic signed [TRIPLE_W-1:0] triple[NUM_DIM][TGT_TAPS];

  always_comb begin
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int tap = 0; tap < TGT_TAPS; tap++) begin
        triple[dim][tap] = 3 * TRIPLE_W'(signed'(i_target[dim][tap]));
      end
    end
  end

  logic       [1:0] tap_r;
  logic             mul_valid;
  tap_prods_t       prod_r       [NUM_POL];
  logic             prod_valid_r;
  logic             prod_last_r;
  logic             corr_done_r;
  corr_t            corr_re_r    [NUM_POL];
  corr_t            corr_im_r    [NUM_POL];

  // tap 0 is formed in the clock in which the sums are complete
  assign mul_valid = sums_done_r || tap_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tap_r        <= '0;
      prod_valid_r <= 1'b0;
      prod_last_r  <= 1'b0;
    end else begin
      tap_r        <= (mul_valid && tap_r != 2'(TGT_TAPS - 1)) ? tap_r + 1'b1 : '0;
      prod_valid_r <= mul_valid;
      prod_last_r  <= mul_valid && tap_r == 2'(TGT_TAPS - 1);
    end
  end

  // products registered one clock after their tap is selected
  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      sign_sums_t                 sums;
      logic signed [TRIPLE_W-1:0] target_i;
      logic signed [TRIPLE_W-1:0] target_q;
      sums     = sums_r[pol][tap_r];
      target_i = (pol == POL_X) ? triple[DIM_XI][tap_r] : triple[DIM_YI][tap_r];
      target_q = (pol == POL_X) ? triple[DIM_XQ][tap_r] : triple[DIM_YQ][tap_r];
      prod_r[pol].re_re <= PROD_W'(sums.re_re) * PROD_W'(target_i);
      prod_r[pol].im_im <= PROD_W'(sums.im_im) * PROD_W'(target_q);
      prod_r[pol].im_re <= PROD_W'(sums.im_re) * PROD_W'(target_q);
      prod_r[pol].re_im <= PROD_W'(sums.re_im) * PROD_W'(target_i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      corr_done_r <= 1'b0;
    end else begin
      corr_done_r <= prod_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      if (i_start) begin
        corr_re_r[pol] <= '0;
        corr_im_r[pol] <= '0;
      end else if (prod_valid_r) begin
        corr_re_r[pol] <= corr_re_r[pol] + PHASE_CORR_W'(prod_r[pol].re_re) +
            PHASE_CORR_W'(prod_r[pol].im_im);
        corr_im_r[pol] <= corr_im_r[pol] + PHASE_CORR_W'(prod_r[pol].im_re) -
            PHASE_CORR_W'(prod_r[pol].re_im);
      end
    end
  end

  // ===========================================================================
  // Scaling and angle of each polarization
  // ===========================================================================

  function automatic logic fits(input corr_t value, input int shift);
    corr_t shifted;
    shifted = value >>> shift;
    return (shifted >= -(PHASE_CORR_W'(1) <<< (PHASE_IN_W - 1))) &&
        (shifted < (PHASE_CORR_W'(1) <<< (PHASE_IN_W - 1)));
  endfunction

  // The CORDICs keep no clear, so their results are taken from a valid chain
  // of this unit, which a clear empties.
  logic [ANGLE_LAT-1:0] angle_chain_r;
  logic                 angle_in_r;
  logic                 angle_out;
  logic [  NUM_POL-1:0] cordic_valid;
  logic                 done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      angle_in_r    <= 1'b0;
      angle_chain_r <= '0;
    end else begin
      angle_in_r    <= corr_done_r;
      angle_chain_r <= {angle_chain_r[ANGLE_LAT-2:0], angle_in_r};
    end
  end

  assign angle_out = angle_chain_r[ANGLE_LAT-1];

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol_angle
    logic signed  [PHASE_IN_W-1:0] angle_re_r;
    logic signed  [PHASE_IN_W-1:0] angle_im_r;
    orm_nco_idx_t                  cordic_angle;
    orm_nco_idx_t                  angle;
    logic signed  [PHASE_IN_W+1:0] unused_mag;
    logic signed  [PHASE_IN_W+1:0] unused_residual;
    orm_trig_t                     centre_sin;
    orm_trig_t                     centre_cos;

    always_ff @(posedge i_clk) begin
      logic [SHIFT_W-1:0] shift;
      shift = SHIFT_W'(MAX_SHIFT);
      for (int candidate = MAX_SHIFT; candidate >= 0; candidate--) begin
        if (fits(corr_re_r[pol], candidate) && fits(corr_im_r[pol], candidate)) begin
          shift = SHIFT_W'(candidate);
        end
      end
      angle_re_r <= PHASE_IN_W'(corr_re_r[pol] >>> shift);
      angle_im_r <= PHASE_IN_W'(corr_im_r[pol] >>> shift);
    end

    orm_cordic #(
        .ROTATE   (1'b0),
        .IN_W     (PHASE_IN_W),
        .PHASE_W  (NCO_IDX_W),
        .STEPS    (PHASE_STEPS),
        .GUARD    (PHASE_GUARD),
        .GAIN_COMP(1'b0)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(angle_in_r),
        .i_x    (angle_re_r),
        .i_y    (angle_im_r),
        .i_phase('0),
        .o_valid(cordic_valid[pol]),
        .o_x    (unused_mag),
        .o_y    (unused_residual),
        .o_phase(cordic_angle)
    );

    // a zero correlation has no angle and keeps the real centre tap
    assign angle = (corr_re_r[pol] == '0 && corr_im_r[pol] == '0) ? '0 : cordic_angle;

    // centre tap from the NCO table
    orm_cfo_sincos u_centre (
        .i_clk(i_clk),
        .i_idx(angle),
        .o_sin(centre_sin),
        .o_cos(centre_cos)
    );

    assign o_centre[pol] = '{re: TAP_W'(centre_cos), im: TAP_W'(centre_sin)};

    logic unused_phase;
    assign unused_phase = ^{cordic_valid[pol], unused_mag, unused_residual};
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r <= 1'b0;
    end else begin
      done_r <= angle_out;
    end
  end

  assign o_busy = busy_r || valid_a_r || valid_b_r || valid_c_r || valid_d_r || sums_done_r ||
      tap_r != '0 || prod_valid_r || corr_done_r || angle_in_r || |angle_chain_r || done_r;
  assign o_done = done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("orm_tap_phase: phase step started while one is running");

  ap_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> ##LATENCY o_done)
  else $error("orm_tap_phase: result not %0d clocks after the start", LATENCY);

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol_check
    // the chain stands in for the CORDIC's own valid
    ap_chain_matches_cordic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_out |-> cordic_valid[pol])
    else $error("orm_tap_phase: angle chain out of step with the CORDIC of polarization %0d", pol);

    ap_centre_magnitude :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> o_centre[pol].re <= TAP_W'(1 << NCO_SIN_FRAC)
          && o_centre[pol].re >= -TAP_W'(1 << NCO_SIN_FRAC)
          && o_centre[pol].im <= TAP_W'(1 << NCO_SIN_FRAC)
          && o_centre[pol].im >= -TAP_W'(1 << NCO_SIN_FRAC))
    else $error("orm_tap_phase: centre tap of polarization %0d beyond the initial magnitude", pol);
  end
`endif

endmodule
