// =============================================================================
// orm_tgt_acc.sv : normal-equation accumulators of the target fit
// =============================================================================

module orm_tgt_acc
  import orm_pkg::*;
  import orm_tgt_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic         [1:0] i_ls_bank,
    input  logic         [1:0] i_three_bank,
    input  logic               i_valid,
    input  orm_tag_t           i_tag,
    input  orm_sym_vec_t       i_x,
    input  orm_sym_vec_t       i_y,
    output logic               o_close,
    output orm_fit_t           o_fit
);

  localparam int PRE_IDX_W = $clog2(PRE_SYM);
  localparam int SUM_W     = $clog2(SYM_PER_CLK + 1) + 1;
  localparam int LANE_W    = SYM_W + 1;
  localparam int SQ_W      = 2 * SYM_W;
  localparam int LAST_SEG  = SEG_PER_SF - 1;

  // corner of preamble symbol n
  function automatic orm_corner_t pre_corner(input int pol, input logic [PRE_IDX_W-1:0] n);
    logic [2*PRE_SYM-1:0] table_bits;
    table_bits = (pol == POL_X) ? PRE_TABLE_X : PRE_TABLE_Y;
    return orm_corner_t'({table_bits[{n, 1'b1}], table_bits[{n, 1'b0}]});
  endfunction

  logic unused_tag;
  assign unused_tag = ^{i_tag.emit, i_tag.hist};

  // ===========================================================================
  // Open, blank and close
  // ===========================================================================

  logic               open_r;
  logic [EPOCH_W-1:0] fit_epoch_r;
  logic               fit_three_r;
  logic               fit_matched_r;
  logic               fit_blanked_r;
  logic               blanked;

  logic               pre_first;
  logic               active;
  logic               three_tap;
  logic               clear;
  logic               contribute;
  logic               close;

  assign pre_first = i_valid && i_tag.pre && i_tag.first;
  assign active = pre_first ? i_ls_bank[i_tag.epoch[0]] :
      (i_valid && open_r && i_tag.epoch == fit_epoch_r);
  assign three_tap = pre_first ? i_three_bank[i_tag.epoch[0]] : fit_three_r;

  assign clear = pre_first;
  assign contribute = active && i_tag.good && (i_tag.pre ? i_tag.matched : i_tag.last);
  assign close = active && !i_tag.pre && i_tag.last && i_tag.seg == SEG_IDX_W'(LAST_SEG);
  assign blanked = active && i_tag.first && !i_tag.good;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (pre_first) begin
      open_r <= i_ls_bank[i_tag.epoch[0]];
    end else if (close) begin
      open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pre_first) begin
      fit_epoch_r   <= i_tag.epoch;
      fit_three_r   <= i_three_bank[i_tag.epoch[0]];
      fit_matched_r <= i_tag.matched;
      fit_blanked_r <= blanked;
    end else if (blanked) begin
      fit_blanked_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Known positions and signs
  // ===========================================================================

  logic [SYM_PER_CLK-1:0]                                known;
  logic [    NUM_DIM-1:0][SYM_PER_CLK-1:0][TGT_TAPS-1:0] neg;

  always_comb begin
    orm_corner_t corner;
    int symbol;
    int newest;
    known  = '0;
    neg    = '0;
    corner = '0;
    symbol = 0;
    newest = 0;
    for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
      symbol = int'(i_tag.beat) * SYM_PER_CLK + lane;

      if (contribute) begin
        if (i_tag.pre) begin
          known[lane] = symbol >= (three_tap ? 2 : 1);
        end else begin
          known[lane] = lane == SYM_PER_CLK - 1 || (lane == SYM_PER_CLK - 2 && !three_tap);
        end
      end

      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          if (i_tag.pre) begin
            corner = (symbol >= delay) ? pre_corner(pol, PRE_IDX_W'(symbol - delay)) : '0;
          end else begin
            newest = (lane == SYM_PER_CLK - 1) ? PILOT_SYM - 1 : PILOT_SYM - 2;
            corner = (newest >= delay) ? i_tag.pilots[pol][newest-delay] : '0;
          end
          neg[2*pol][lane][delay]   = corner.i_neg;
          neg[2*pol+1][lane][delay] = corner.q_neg;
        end
      end
    end
  end

  logic                                                         sign_clear_r;
  logic                                                         sign_close_r;
  logic                                                         sign_three_r;
  logic        [SYM_PER_CLK-1:0]                                sign_known_r;
  logic        [    NUM_DIM-1:0][SYM_PER_CLK-1:0][TGT_TAPS-1:0] sign_neg_r;
  logic signed [      SYM_W-1:0]                                sign_y_r     [NUM_DIM][SYM_PER_CLK];

  always_ff @(posedge i_clk) begin
    sign_three_r <= three_tap;
    sign_known_r <= known;
    sign_neg_r   <= neg;
    for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
      sign_y_r[DIM_XI][lane] <= i_x[lane].re;
      sign_y_r[DIM_XQ][lane] <= i_x[lane].im;
      sign_y_r[DIM_YI][lane] <= i_y[lane].re;
      sign_y_r[DIM_YQ][lane] <= i_y[lane].im;
    end
  end

  // ===========================================================================
  // Terms of each position
  // ===========================================================================

  // s_i s_j, zero off the known positions and for an unused tap
  function automatic logic signed [1:0] unit_product(input logic known_pos, input logic neg_i,
                                                     input logic neg_j, input logic used);
    if (!known_pos || !used) begin
      return 2'sd0;
    end
    return (neg_i ^ neg_j) ? -2'sd1 : 2'sd1;
  endfunction

  logic                     term_clear_r;
  logic                     term_close_r;
  logic        [ SUM_W-1:0] term_count_r;
  logic signed [GRAM_W-1:0] term_g01_r   [NUM_DIM][SYM_PER_CLK];
  logic signed [GRAM_W-1:0] term_g02_r   [NUM_DIM][SYM_PER_CLK];
  logic signed [GRAM_W-1:0] term_g12_r   [NUM_DIM][SYM_PER_CLK];
  logic signed [LANE_W-1:0] term_b_r     [NUM_DIM][SYM_PER_CLK] [TGT_TAPS];
  logic        [  SQ_W-1:0] term_q_r     [NUM_DIM][SYM_PER_CLK];

  always_ff @(posedge i_clk) begin
    logic signed [LANE_W-1:0] sample;
    logic [SUM_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
      count = count + SUM_W'(sign_known_r[lane]);
    end
    term_count_r <= count;

    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        sample = sign_known_r[lane] ? LANE_W'(sign_y_r[dim][lane]) : '0;
        term_q_r[dim][lane] <= SQ_W'(SQ_W'(sample) * SQ_W'(sample));
        term_g01_r[dim][lane] <= GRAM_W'(unit_product(
            sign_known_r[lane], sign_neg_r[dim][lane][0], sign_neg_r[dim][lane][1], 1'b1
        ));
        term_g02_r[dim][lane] <= GRAM_W'(unit_product(
            sign_known_r[lane], sign_neg_r[dim][lane][0], sign_neg_r[dim][lane][2], sign_three_r
        ));
        term_g12_r[dim][lane] <= GRAM_W'(unit_product(
            sign_known_r[lane], sign_neg_r[dim][lane][1], sign_neg_r[dim][lane][2], sign_three_r
        ));
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          if (delay == TGT_TAPS - 1 && !sign_three_r) begin
            term_b_r[dim][lane][delay] <= '0;
          end else begin
            term_b_r[dim][lane][delay] <= sign_neg_r[dim][lane][delay] ? -sample : sample;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sums of a beat
  // ===========================================================================

  logic                                                beat_clear_r;
  logic                                                beat_close_r;
  logic        [  SUM_W-1:0]                           beat_count_r;
  logic signed [NUM_DIM-1:0][  GRAM_W-1:0]             beat_g01_r;
  logic signed [NUM_DIM-1:0][  GRAM_W-1:0]             beat_g02_r;
  logic signed [NUM_DIM-1:0][  GRAM_W-1:0]             beat_g12_r;
  logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][CORR_W-1:0] beat_b_r;
  logic        [NUM_DIM-1:0][ POWER_W-1:0]             beat_q_r;

  always_ff @(posedge i_clk) begin
    logic signed [GRAM_W-1:0] g01;
    logic signed [GRAM_W-1:0] g02;
    logic signed [GRAM_W-1:0] g12;
    logic signed [TGT_TAPS-1:0][CORR_W-1:0] b;
    logic [POWER_W-1:0] q;
    beat_count_r <= term_count_r;
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      g01 = '0;
      g02 = '0;
      g12 = '0;
      b   = '0;
      q   = '0;
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        g01 = g01 + term_g01_r[dim][lane];
        g02 = g02 + term_g02_r[dim][lane];
        g12 = g12 + term_g12_r[dim][lane];
        q   = q + POWER_W'(term_q_r[dim][lane]);
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          b[delay] = b[delay] + CORR_W'(term_b_r[dim][lane][delay]);
        end
      end
      beat_g01_r[dim] <= g01;
      beat_g02_r[dim] <= g02;
      beat_g12_r[dim] <= g12;
      beat_b_r[dim]   <= b;
      beat_q_r[dim]   <= q;
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  logic                       close_r;
  logic         [COUNT_W-1:0] count_r;
  orm_fit_dim_t [NUM_DIM-1:0] sum_r;

  // clear and close travel with the beat, the accumulators start cleared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sign_clear_r <= 1'b1;
      sign_close_r <= 1'b0;
      term_clear_r <= 1'b1;
      term_close_r <= 1'b0;
      beat_clear_r <= 1'b1;
      beat_close_r <= 1'b0;
      close_r      <= 1'b0;
      count_r      <= '0;
    end else begin
      sign_clear_r <= clear;
      sign_close_r <= close;
      term_clear_r <= sign_clear_r;
      term_close_r <= sign_close_r;
      beat_clear_r <= term_clear_r;
      beat_close_r <= term_close_r;
      close_r      <= beat_close_r;
      count_r      <= (beat_clear_r ? '0 : count_r) + COUNT_W'(beat_count_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      if (beat_clear_r) begin
        sum_r[dim].g01 <= beat_g01_r[dim];
        sum_r[dim].g02 <= beat_g02_r[dim];
        sum_r[dim].g12 <= beat_g12_r[dim];
        sum_r[dim].b   <= beat_b_r[dim];
        sum_r[dim].q   <= beat_q_r[dim];
      end else begin
        sum_r[dim].g01 <= sum_r[dim].g01 + beat_g01_r[dim];
        sum_r[dim].g02 <= sum_r[dim].g02 + beat_g02_r[dim];
        sum_r[dim].g12 <= sum_r[dim].g12 + beat_g12_r[dim];
        sum_r[dim].q   <= sum_r[dim].q + beat_q_r[dim];
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          sum_r[dim].b[delay] <= sum_r[dim].b[delay] + beat_b_r[dim][delay];
        end
      end
    end
  end

  // fit fields beside the pipeline
  logic [EPOCH_W-1:0] close_epoch_r   [4];
  logic [        3:0] close_three_r;
  logic [        3:0] close_matched_r;
  logic [        3:0] close_blanked_r;

  always_ff @(posedge i_clk) begin
    close_epoch_r[0]   <= fit_epoch_r;
    close_three_r[0]   <= fit_three_r;
    close_matched_r[0] <= fit_matched_r;
    close_blanked_r[0] <= fit_blanked_r;
    for (int stage = 1; stage < 4; stage++) begin
      close_epoch_r[stage]   <= close_epoch_r[stage-1];
      close_three_r[stage]   <= close_three_r[stage-1];
      close_matched_r[stage] <= close_matched_r[stage-1];
      close_blanked_r[stage] <= close_blanked_r[stage-1];
    end
  end

  assign o_close         = close_r;
  assign o_fit.epoch     = close_epoch_r[3];
  assign o_fit.three_tap = close_three_r[3];
  assign o_fit.matched   = close_matched_r[3];
  assign o_fit.blanked   = close_blanked_r[3];
  assign o_fit.count     = count_r;
  assign o_fit.dim       = sum_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(POS_MAX))
  else $error("orm_tgt_acc: more known positions than a superframe holds");
`endif

endmodule
