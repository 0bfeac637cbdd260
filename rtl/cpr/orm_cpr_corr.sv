// =============================================================================
// orm_cpr_corr.sv : boundary correlation and known target energy
// =============================================================================

module orm_cpr_corr
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_live,
    input  logic                        i_start,
    input  logic                        i_stop,
    input  orm_tag_t                    i_tag,
    input  orm_sym_vec_t                i_x,
    input  orm_sym_vec_t                i_y,
    input  orm_tgt_set_t [         1:0] i_tgt_bank,
    output logic                        o_valid,
    output logic signed  [  CORR_W-1:0] o_cr,
    output logic signed  [  CORR_W-1:0] o_ci,
    output logic         [ENERGY_W-1:0] o_energy,
    output logic signed  [   MID_W-1:0] o_mr,
    output logic signed  [   MID_W-1:0] o_mi,
    output orm_cpr_bnd_t                o_bnd
);

  // The references are sums of signed taps, so each sum over positions splits
  // into sign-weighted sums of the symbols, taken per beat and per unit, and
  // the taps multiply them once a unit, when it closes.
  localparam int SUM_W = SYM_W + $clog2(PRE_SYM) + 1;
  localparam int K_W = $clog2(PRE_SYM) + 2;
  localparam int CNT_W = $clog2(PRE_SYM) + 1;
  localparam int PAIRS = 3;
  localparam int PROD_W = TGT_W + SUM_W;
  localparam int HH_W = 2 * TGT_W;
  localparam int TERM_W = HH_W + K_W + 3;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [K_W-1:0] k_t;
  typedef logic signed [TGT_W-1:0] tap_t;
  typedef tap_t [TGT_TAPS-1:0] taps_t;

  // tap pairs (0, 1), (0, 2), (1, 2) of the cross terms of R^2
  localparam int PAIR_A[PAIRS] = '{0, 0, 1};
  localparam int PAIR_B[PAIRS] = '{1, 2, 2};

  // one entry of the unit pipeline
  typedef struct packed {
    logic         unit;    // a unit closes
    logic         empty;   // the unit contributes nothing
    logic         cut;     // a stream starts or a drain stops, close what is open
    logic         closes;  // the unit closes its boundary
    logic         fill;    // a drain stopped, fillers follow
    orm_cpr_bnd_t bnd;
  } token_t;

  // ===========================================================================
  // Known positions and symbol signs
  // ===========================================================================

  logic three_tap;
  logic [SYM_PER_CLK-1:0] known;
  logic [NUM_DIM-1:0][SYM_PER_CLK-1:0][TGT_TAPS-1:0] neg;

  assign three_tap = i_tgt_bank[i_tag.epoch[0]].three_tap;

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

      // pilots: 95 always, 94 for the 2-tap target
      if (i_live && !i_tag.pre && i_tag.last) begin
        if (lane == SYM_PER_CLK - 1 || (lane == SYM_PER_CLK - 2 && !three_tap)) begin
          known[lane] = 1'b1;
        end
      end

      // matched preamble from its third (3 taps) or second symbol
      if (i_live && i_tag.pre && i_tag.matched) begin
        if (symbol >= (three_tap ? 2 : 1)) begin
          known[lane] = 1'b1;
        end
      end

      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          if (i_tag.pre) begin
            corner = (symbol >= delay) ? orm_cpr_pre_corner(pol, PRE_IDX_W'(symbol - delay)) : '0;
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

  logic                                                         sign_valid_r;
  logic                                                         sign_live_r;
  logic                                                         sign_start_r;
  orm_tag_t                                                     sign_tag_r;
  logic        [SYM_PER_CLK-1:0]                                sign_known_r;
  logic        [    NUM_DIM-1:0][SYM_PER_CLK-1:0][TGT_TAPS-1:0] sign_neg_r;
  logic signed [      SYM_W-1:0]                                sign_y_r     [NUM_DIM][SYM_PER_CLK];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sign_live_r  <= i_live;
      sign_start_r <= i_start;
      sign_tag_r   <= i_tag;
      sign_known_r <= known;
      sign_neg_r   <= neg;
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        sign_y_r[DIM_XI][lane] <= i_x[lane].re;
        sign_y_r[DIM_XQ][lane] <= i_x[lane].im;
        sign_y_r[DIM_YI][lane] <= i_y[lane].re;
        sign_y_r[DIM_YQ][lane] <= i_y[lane].im;
      end
    end
  end

  // ===========================================================================
  // Sign-weighted sums of a beat
  // ===========================================================================

  // own sums take the dimension's own symbols, cross sums the other component
  // of the same polarization (Q for I, I for Q), both with the dimension's signs
  sum_t                 beat_own_r   [NUM_DIM][TGT_TAPS];
  sum_t                 beat_cross_r [NUM_DIM][TGT_TAPS];
  k_t                   beat_k_r     [NUM_DIM][   PAIRS];
  logic     [CNT_W-1:0] beat_count_r;
  logic                 beat_valid_r;
  logic                 beat_live_r;
  logic                 beat_start_r;
  orm_tag_t             beat_tag_r;

  always_ff @(posedge i_clk) begin
    sum_t             own_sum;
    sum_t             cross_sum;
    k_t               pair;
    logic [CNT_W-1:0] count;
    if (sign_valid_r) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          own_sum   = '0;
          cross_sum = '0;
          for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
            if (sign_known_r[lane]) begin
              if (sign_neg_r[dim][lane][delay]) begin
                own_sum -= SUM_W'(sign_y_r[dim][lane]);
                cross_sum -= SUM_W'(sign_y_r[dim^1][lane]);
              end else begin
                own_sum += SUM_W'(sign_y_r[dim][lane]);
                cross_sum += SUM_W'(sign_y_r[dim^1][lane]);
              end
            end
          end
          beat_own_r[dim][delay]   <= own_sum;
          beat_cross_r[dim][delay] <= cross_sum;
        end
        for (int index = 0; index < PAIRS; index++) begin
          pair = '0;
          for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
            if (sign_known_r[lane]) begin
              pair += (sign_neg_r[dim][lane][PAIR_A[index]] ^
                       sign_neg_r[dim][lane][PAIR_B[index]]) ? -K_W'(1) : K_W'(1);
            end
          end
          beat_k_r[dim][index] <= pair;
        end
      end
      count = '0;
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        count += CNT_W'(sign_known_r[lane]);
      end
      beat_count_r <= count;
      beat_live_r  <= sign_live_r;
      beat_start_r <= sign_start_r;
      beat_tag_r   <= sign_tag_r;
    end
  end

  // ===========================================================================
  // Middle pilot
  // ===========================================================================

  // Symbol 94 of a segment's last beat with the 3-tap target, where it is the
  // one lane of the pilot run that the known positions leave out.
  localparam int MID_LANE   = SYM_PER_CLK - 2;
  localparam int MID_TAPS   = 2;
  localparam int MID_PROD_W = SYM_W + REF_W;

  logic                                    beat_mid_r;
  logic signed [  SYM_W-1:0]               beat_mid_y_r   [NUM_DIM];
  logic        [NUM_DIM-1:0][MID_TAPS-1:0] beat_mid_neg_r;

  always_ff @(posedge i_clk) begin
    if (sign_valid_r) begin
      beat_mid_r <= sign_live_r && !sign_tag_r.pre && sign_tag_r.last && !sign_known_r[MID_LANE];
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        beat_mid_y_r[dim]   <= sign_y_r[dim][MID_LANE];
        beat_mid_neg_r[dim] <= sign_neg_r[dim][MID_LANE][MID_TAPS-1:0];
      end
    end
  end

  // ===========================================================================
  // Sums of a unit
  // ===========================================================================

  sum_t               unit_own_r   [NUM_DIM][TGT_TAPS];
  sum_t               unit_cross_r [NUM_DIM][TGT_TAPS];
  k_t                 unit_k_r     [NUM_DIM][   PAIRS];
  logic   [CNT_W-1:0] unit_count_r;
  logic               unit_virt_r;
  logic               unit_start_r;
  logic               unit_bank_r;
  logic               unit_open_r;
  token_t             unit_token_r;

  logic               sign_stop_r;
  logic               beat_stop_r;
  logic               stream_cut;
  logic               unit_cut;

  logic               unused_tag;
  assign unused_tag = ^beat_tag_r;

  logic unit_first;
  logic unit_close;

  assign unit_first = beat_tag_r.first;
  assign unit_close = beat_valid_r && beat_tag_r.last;

  // A unit of a drain that is still open when a stream starts, or when an
  // orphan stops the drain, is closed at once with its boundary and
  // contributes nothing. Closing at the orphan gives the same boundary as
  // closing at the next stream start, because orphans contribute to none.
  assign stream_cut = beat_valid_r && beat_live_r && beat_start_r;
  assign unit_cut   = (stream_cut || beat_stop_r) && unit_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_open_r <= 1'b0;
    end else if (beat_valid_r) begin
      unit_open_r <= !beat_tag_r.last;
    end else if (beat_stop_r) begin
      unit_open_r <= 1'b0;
    end
  end

  // open sums, a unit's first beat starts them afresh
  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          unit_own_r[dim][delay] <= beat_own_r[dim][delay] +
              (unit_first ? '0 : unit_own_r[dim][delay]);
          unit_cross_r[dim][delay] <= beat_cross_r[dim][delay] +
              (unit_first ? '0 : unit_cross_r[dim][delay]);
        end
        for (int index = 0; index < PAIRS; index++) begin
          unit_k_r[dim][index] <= beat_k_r[dim][index] + (unit_first ? '0 : unit_k_r[dim][index]);
        end
      end
      unit_count_r <= beat_count_r + (unit_first ? '0 : unit_count_r);
      unit_virt_r  <= !beat_live_r && (unit_first || unit_virt_r);
      unit_start_r <= unit_first ? beat_start_r : unit_start_r;
      unit_bank_r  <= beat_tag_r.epoch[0];
    end
  end

  // the token goes down with the closed sums, or alone for a stream start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_token_r <= '0;
    end else begin
      if (unit_cut) begin
        unit_token_r <= '{
            unit: 1'b1,
            empty: 1'b1,
            cut: 1'b0,
            closes: 1'b1,
            fill: beat_stop_r,
            bnd: '{
                virt: unit_virt_r,
                start: unit_start_r,
                mid: 1'b0,
                bank: unit_bank_r,
                fill: 1'b0
            }
        };
      end else begin
        unit_token_r <= '{
            unit: unit_close,
            empty: 1'b0,
            cut: stream_cut || beat_stop_r,
            closes: beat_tag_r.pre || beat_tag_r.seg != SEG_IDX_W'(SEG_PER_SF - 1),
            fill: beat_stop_r,
            bnd: '{
                virt: !beat_live_r && (unit_first || unit_virt_r),
                start: unit_first ? beat_start_r : unit_start_r,
                mid: beat_mid_r,
                bank: beat_tag_r.epoch[0],
                fill: 1'b0
            }
        };
      end
    end
  end

  // ===========================================================================
  // Taps times the sums
  // ===========================================================================

  // the taps of the unit's epoch, taken at its first beat
  taps_t [NUM_DIM-1:0] unit_taps_r;

  always_ff @(posedge i_clk) begin
    orm_tgt_set_t unit_tgt;
    unit_tgt = i_tgt_bank[beat_tag_r.epoch[0]];
    if (beat_valid_r && unit_first) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        unit_taps_r[dim] <= unit_tgt.dim[dim].h;
        if (!unit_tgt.three_tap) begin
          unit_taps_r[dim][TGT_TAPS-1] <= '0;
        end
      end
    end
  end

  // The middle pilot lies in a segment's last beat, so the taps of the
  // segment are already held when its reference is formed.
  logic                     unit_mid_r;
  logic signed  [SYM_W-1:0] unit_mid_y_r  [NUM_DIM];
  orm_cpr_ref_t             unit_mid_ref_r[NUM_DIM];

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      unit_mid_r <= beat_mid_r;
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        unit_mid_y_r[dim]   <= beat_mid_y_r[dim];
        unit_mid_ref_r[dim] <= orm_cpr_ref(unit_taps_r[dim], {1'b0, beat_mid_neg_r[dim]}, 1'b0);
      end
    end
  end

  logic signed [    PROD_W-1:0] prod_own_r      [NUM_DIM] [TGT_TAPS];
  logic signed [    PROD_W-1:0] prod_cross_r    [NUM_DIM] [TGT_TAPS];
  logic        [      HH_W-1:0] prod_sq_r       [NUM_DIM];
  logic signed [      HH_W-1:0] prod_hh_r       [NUM_DIM] [   PAIRS];
  k_t                           prod_k_r        [NUM_DIM] [   PAIRS];
  logic        [     CNT_W-1:0] prod_count_r;
  token_t                       prod_token_r;
  logic signed [MID_PROD_W-1:0] prod_mid_own_r  [NUM_DIM];
  logic signed [MID_PROD_W-1:0] prod_mid_cross_r[NUM_DIM];
  logic                         prod_mid_r;

  always_ff @(posedge i_clk) begin
    logic [HH_W-1:0] square;
    if (unit_token_r.unit) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        square = '0;
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          prod_own_r[dim][delay]   <= PROD_W'(unit_taps_r[dim][delay] * unit_own_r[dim][delay]);
          prod_cross_r[dim][delay] <= PROD_W'(unit_taps_r[dim][delay] * unit_cross_r[dim][delay]);
          square += HH_W'(unit_taps_r[dim][delay] * unit_taps_r[dim][delay]);
        end
        prod_sq_r[dim] <= square;
        for (int index = 0; index < PAIRS; index++) begin
          prod_hh_r[dim][index] <= HH_W'(unit_taps_r[dim][PAIR_A[index]] * unit_taps_r[dim][PAIR_B[index]]);
        end
      end
      prod_k_r     <= unit_k_r;
      prod_count_r <= unit_count_r;

      // middle pilot, own component and the other one of its polarization
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        prod_mid_own_r[dim]   <= MID_PROD_W'(unit_mid_y_r[dim] * unit_mid_ref_r[dim]);
        prod_mid_cross_r[dim] <= MID_PROD_W'(unit_mid_y_r[dim^1] * unit_mid_ref_r[dim]);
      end
      prod_mid_r <= unit_mid_r && !unit_token_r.empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_token_r <= '0;
    end else begin
      prod_token_r <= unit_token_r;
    end
  end

  // ===========================================================================
  // Unit sums
  // ===========================================================================

  // CR = 3 sum H own, CI = 3 sum +-H cross (+ for I, - for Q),
  // E = 9 sum (count H^2 + 2 sum H_a H_b K_ab)
  logic signed [  CORR_W-1:0] part_cr_r;
  logic signed [  CORR_W-1:0] part_ci_r;
  logic signed [ENERGY_W-1:0] part_e_r;
  logic signed [   MID_W-1:0] part_mr_r;
  logic signed [   MID_W-1:0] part_mi_r;
  token_t                     part_token_r;

  always_ff @(posedge i_clk) begin
    logic signed [  CORR_W-1:0] sum_cr;
    logic signed [  CORR_W-1:0] sum_ci;
    logic signed [ENERGY_W-1:0] sum_e;
    if (prod_token_r.unit) begin
      sum_cr = '0;
      sum_ci = '0;
      sum_e  = '0;
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int delay = 0; delay < TGT_TAPS; delay++) begin
          sum_cr += CORR_W'(prod_own_r[dim][delay]);
          if (dim % 2 == 0) begin
            sum_ci += CORR_W'(prod_cross_r[dim][delay]);
          end else begin
            sum_ci -= CORR_W'(prod_cross_r[dim][delay]);
          end
        end
        sum_e += ENERGY_W'(signed'({1'b0, prod_sq_r[dim]}) * signed'({1'b0, prod_count_r}));
        for (int index = 0; index < PAIRS; index++) begin
          sum_e += ENERGY_W'(TERM_W'(prod_hh_r[dim][index] * prod_k_r[dim][index]) <<< 1);
        end
      end
      part_cr_r <= prod_token_r.empty ? '0 : (sum_cr <<< 1) + sum_cr;
      part_ci_r <= prod_token_r.empty ? '0 : (sum_ci <<< 1) + sum_ci;
      part_e_r  <= prod_token_r.empty ? '0 : (sum_e <<< 3) + sum_e;

      part_mr_r <= '0;
      part_mi_r <= '0;
      if (prod_mid_r) begin
        part_mr_r <= MID_W'(prod_mid_own_r[DIM_XI]) + MID_W'(prod_mid_own_r[DIM_XQ]) +
            MID_W'(prod_mid_own_r[DIM_YI]) + MID_W'(prod_mid_own_r[DIM_YQ]);
        part_mi_r <= MID_W'(prod_mid_cross_r[DIM_XI]) - MID_W'(prod_mid_cross_r[DIM_XQ]) +
            MID_W'(prod_mid_cross_r[DIM_YI]) - MID_W'(prod_mid_cross_r[DIM_YQ]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_token_r <= '0;
    end else begin
      part_token_r <= prod_token_r;
    end
  end

  // ===========================================================================
  // Boundary accumulation
  // ===========================================================================

  // Boundary 127 stays open over the preamble that follows it. A unit that
  // starts a stream closes whatever is still open when its first beat passes.
  logic                        acc_open_r;
  logic signed  [  CORR_W-1:0] acc_cr_r;
  logic signed  [  CORR_W-1:0] acc_ci_r;
  logic         [ENERGY_W-1:0] acc_e_r;
  logic signed  [   MID_W-1:0] acc_mr_r;
  logic signed  [   MID_W-1:0] acc_mi_r;
  orm_cpr_bnd_t                acc_bnd_r;

  logic                        cut_close;
  logic                        unit_add;
  logic                        join_unit;
  logic signed  [  CORR_W-1:0] sum_cr;
  logic signed  [  CORR_W-1:0] sum_ci;
  logic         [ENERGY_W-1:0] sum_e;
  logic signed  [   MID_W-1:0] sum_mr;
  logic signed  [   MID_W-1:0] sum_mi;
  orm_cpr_bnd_t                sum_bnd;

  logic                        unused_empty;
  assign unused_empty = part_token_r.empty;

  assign cut_close = part_token_r.cut && acc_open_r;
  assign unit_add = part_token_r.unit;
  assign join_unit = acc_open_r;

  assign sum_cr = (join_unit ? acc_cr_r : '0) + part_cr_r;
  assign sum_ci = (join_unit ? acc_ci_r : '0) + part_ci_r;
  assign sum_e = (join_unit ? acc_e_r : '0) + ENERGY_W'(part_e_r);
  assign sum_mr = (join_unit ? acc_mr_r : '0) + part_mr_r;
  assign sum_mi = (join_unit ? acc_mi_r : '0) + part_mi_r;
  assign sum_bnd = join_unit ?
      '{
          virt: acc_bnd_r.virt && part_token_r.bnd.virt,
          start: acc_bnd_r.start,
          mid: acc_bnd_r.mid || part_token_r.bnd.mid,
          bank: acc_bnd_r.bank,
          fill: 1'b0
      }
      : part_token_r.bnd;

  always_ff @(posedge i_clk) begin
    if (unit_add) begin
      acc_cr_r  <= sum_cr;
      acc_ci_r  <= sum_ci;
      acc_e_r   <= sum_e;
      acc_mr_r  <= sum_mr;
      acc_mi_r  <= sum_mi;
      acc_bnd_r <= sum_bnd;
    end
  end

  // After a drain that an orphan stops, SPAN_MAX fillers follow the closed
  // boundaries so that the smoothing completes the ended stream at once. The
  // orphans repeat positions that the drain has already written, so the
  // boundaries of the next stream come too late for the units still in the
  // ring.
  localparam int FILL_W = $clog2(SPAN_MAX + 1);

  logic [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (part_token_r.fill) begin
      fill_r <= FILL_W'(SPAN_MAX);
    end else if (fill_r != '0) begin
      fill_r <= fill_r - FILL_W'(1);
    end
  end

  // closed boundary
  always_ff @(posedge i_clk) begin
    if (cut_close) begin
      o_cr     <= acc_cr_r;
      o_ci     <= acc_ci_r;
      o_energy <= acc_e_r;
      o_mr     <= acc_mr_r;
      o_mi     <= acc_mi_r;
      o_bnd    <= acc_bnd_r;
    end else if (unit_add && part_token_r.closes) begin
      o_cr     <= sum_cr;
      o_ci     <= sum_ci;
      o_energy <= sum_e;
      o_mr     <= sum_mr;
      o_mi     <= sum_mi;
      o_bnd    <= sum_bnd;
    end else if (fill_r != '0) begin
      o_cr     <= '0;
      o_ci     <= '0;
      o_energy <= '0;
      o_mr     <= '0;
      o_mi     <= '0;
      o_bnd    <= '{virt: 1'b1, start: 1'b0, mid: 1'b0, bank: 1'b0, fill: 1'b1};
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sign_valid_r <= 1'b0;
      sign_stop_r  <= 1'b0;
      beat_valid_r <= 1'b0;
      beat_stop_r  <= 1'b0;
      acc_open_r   <= 1'b0;
      o_valid      <= 1'b0;
    end else begin
      sign_valid_r <= i_valid;
      sign_stop_r  <= i_stop;
      beat_valid_r <= sign_valid_r;
      beat_stop_r  <= sign_stop_r;
      o_valid      <= cut_close || (unit_add && part_token_r.closes) || (fill_r != '0);
      if (unit_add) begin
        acc_open_r <= !part_token_r.closes;
      end else if (cut_close) begin
        acc_open_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a stream starts on the first beat of a unit
  ap_start_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_live && i_start |-> i_tag.first)
  else $error("orm_cpr_corr: stream starts inside a unit");

  // A unit that holds real beats is cut short when the input resumes inside
  // it during its drain. That input is legal, so the case is covered only.
  cp_cut_real :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) unit_cut && !unit_virt_r);

  // a filler never meets a closed boundary
  ap_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_r != '0 |-> !cut_close && !(unit_add && part_token_r.closes))
  else $error("orm_cpr_corr: filler on the clock of a closed boundary");

  // the stop comes with no beat
  ap_stop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> !i_valid)
  else $error("orm_cpr_corr: drain stop on the clock of a beat");

  // a stream start and a unit's close never meet in one token
  ap_one_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_token_r.cut |-> !part_token_r.unit)
  else $error("orm_cpr_corr: two boundaries close on one token");
`endif

endmodule
