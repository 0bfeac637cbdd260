// =============================================================================
// orm_cpr_smooth.sv : boundary phase smoothing modulo a quarter turn
// =============================================================================

module orm_cpr_smooth
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  orm_cpr_set_t [1:0] i_set,
    input  logic               i_valid,
    input  orm_phase_t         i_phase,
    input  orm_phase_t         i_check,
    input  logic               i_present,
    input  orm_cpr_bnd_t       i_bnd,
    output logic               o_valid,
    output orm_cpr_rec_t       o_rec
);

  typedef struct packed {
    logic         present;
    orm_cpr_bnd_t bnd;
    orm_phase_t   phase;
    orm_phase_t   check;
  } entry_t;

  typedef logic signed [RES_W-1:0] residual_t;

  // ===========================================================================
  // Window of boundaries k-4 .. k+4, newest at the top
  // ===========================================================================

  entry_t              window_r [WINDOW];
  logic   [WINDOW-1:0] filled_r;
  logic                shift_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int index = 0; index < WINDOW - 1; index++) begin
        window_r[index] <= window_r[index+1];
      end
      window_r[WINDOW-1] <= '{present: i_present, bnd: i_bnd, phase: i_phase, check: i_check};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else if (i_valid) begin
      filled_r <= {1'b1, filled_r[WINDOW-1:1]};
    end
  end

  // ===========================================================================
  // Neighbours, reference and residuals
  // ===========================================================================

  orm_cpr_set_t              set;
  logic         [WINDOW-1:0] member;
  logic         [WINDOW-1:0] usable;
  logic                      has_ref;
  orm_phase_t                ref_phase;
  residual_t                 residual  [WINDOW];
  logic         [       2:0] span;

  assign set  = i_set[window_r[CENTER].bnd.bank];
  assign span = (set.span > 3'(SPAN_MAX)) ? 3'(SPAN_MAX) : set.span;

  always_comb begin
    logic link;
    int   offset;

    // same stream: no stream start between k and the neighbour
    member = '0;
    member[CENTER] = !window_r[CENTER].bnd.virt;
    link = !window_r[CENTER].bnd.start;
    for (offset = 1; offset <= SPAN_MAX; offset++) begin
      member[CENTER-offset] = link && filled_r[CENTER-offset] && !window_r[CENTER-offset].bnd.virt;
      link = link && !window_r[CENTER-offset].bnd.start;
    end
    link = 1'b1;
    for (offset = 1; offset <= SPAN_MAX; offset++) begin
      link = link && !window_r[CENTER+offset].bnd.start;
      member[CENTER+offset] = link && !window_r[CENTER+offset].bnd.virt;
    end

    for (int index = 0; index < WINDOW; index++) begin
      offset = (index > CENTER) ? index - CENTER : CENTER - index;
      usable[index] = member[index] && window_r[index].present && (offset <= int'(span));
    end

    // nearest usable boundary, earlier first at equal distance
    has_ref   = usable[CENTER];
    ref_phase = window_r[CENTER].phase;
    for (offset = 1; offset <= SPAN_MAX; offset++) begin
      if (!has_ref && usable[CENTER-offset]) begin
        has_ref   = 1'b1;
        ref_phase = window_r[CENTER-offset].phase;
      end
      if (!has_ref && usable[CENTER+offset]) begin
        has_ref   = 1'b1;
        ref_phase = window_r[CENTER+offset].phase;
      end
    end

    // residual wrapped to an eighth of a turn either side
    for (int index = 0; index < WINDOW; index++) begin
      residual[index] = RES_W'(window_r[index].phase - ref_phase);
    end
  end

  logic                         res_valid_r;
  residual_t                    res_r              [WINDOW];
  logic         [   WINDOW-1:0] res_usable_r;
  logic         [ WEIGHT_W-1:0] res_weight_r       [WINDOW];
  logic         [QUARTER_W-1:0] res_thr_r;
  logic                         res_has_ref_r;
  orm_phase_t                   res_ref_r;
  orm_cpr_bnd_t                 res_bnd_r;
  orm_phase_t                   res_check_r;
  logic                         res_present_r;
  logic                         res_next_present_r;
  orm_phase_t                   res_next_phase_r;

  always_ff @(posedge i_clk) begin
    if (shift_r) begin
      for (int index = 0; index < WINDOW; index++) begin
        res_r[index]        <= residual[index];
        res_weight_r[index] <= set.weight[(index>CENTER)?index-CENTER : CENTER-index];
      end
      res_usable_r       <= usable;
      res_thr_r          <= set.outlier_thr;
      res_has_ref_r      <= has_ref;
      res_ref_r          <= ref_phase;
      res_bnd_r          <= window_r[CENTER].bnd;
      res_check_r        <= window_r[CENTER].check;
      res_present_r      <= window_r[CENTER].present;

      // the next boundary confirms a slip, whatever the span
      res_next_present_r <= member[CENTER+1] && window_r[CENTER+1].present;
      res_next_phase_r   <= window_r[CENTER+1].phase;
    end
  end

  // ===========================================================================
  // Outliers and weights
  // ===========================================================================

  logic signed  [ WPROD_W-1:0] wprod_r              [WINDOW];
  logic         [WEIGHT_W-1:0] wkept_r              [WINDOW];
  logic                        wprod_valid_r;
  logic                        wprod_has_ref_r;
  orm_phase_t                  wprod_ref_r;
  orm_cpr_bnd_t                wprod_bnd_r;
  orm_phase_t                  wprod_check_r;
  logic                        wprod_present_r;
  logic                        wprod_next_present_r;
  orm_phase_t                  wprod_next_phase_r;

  always_ff @(posedge i_clk) begin
    logic signed [RES_W:0] wide;
    logic        [RES_W:0] magnitude;
    if (res_valid_r) begin
      for (int index = 0; index < WINDOW; index++) begin
        wide      = (RES_W + 1)'(res_r[index]);
        magnitude = wide[RES_W] ? (RES_W + 1)'(-wide) : (RES_W + 1)'(wide);
        if (res_usable_r[index] && magnitude <= (RES_W + 1)'(res_thr_r)) begin
          wprod_r[index] <= WPROD_W'(signed'({1'b0, res_weight_r[index]}) * res_r[index]);
          wkept_r[index] <= res_weight_r[index];
        end else begin
          wprod_r[index] <= '0;
          wkept_r[index] <= '0;
        end
      end
      wprod_has_ref_r      <= res_has_ref_r;
      wprod_ref_r          <= res_ref_r;
      wprod_bnd_r          <= res_bnd_r;
      wprod_check_r        <= res_check_r;
      wprod_present_r      <= res_present_r;
      wprod_next_present_r <= res_next_present_r;
      wprod_next_phase_r   <= res_next_phase_r;
    end
  end

  // ===========================================================================
  // Sums
  // ===========================================================================

  logic signed  [WSUM_W-1:0] sum_a_r;
  logic         [BSUM_W-1:0] sum_b_r;
  logic                      sum_valid_r;
  logic                      sum_has_ref_r;
  orm_phase_t                sum_ref_r;
  orm_cpr_bnd_t              sum_bnd_r;
  orm_phase_t                sum_check_r;
  logic                      sum_present_r;
  logic                      sum_next_present_r;
  orm_phase_t                sum_next_phase_r;

  always_ff @(posedge i_clk) begin
    logic signed [WSUM_W-1:0] sum_a;
    logic        [BSUM_W-1:0] sum_b;
    if (wprod_valid_r) begin
      sum_a = '0;
      sum_b = '0;
      for (int index = 0; index < WINDOW; index++) begin
        sum_a += WSUM_W'(wprod_r[index]);
        sum_b += BSUM_W'(wkept_r[index]);
      end
      sum_a_r            <= sum_a;
      sum_b_r            <= sum_b;
      sum_has_ref_r      <= wprod_has_ref_r;
      sum_ref_r          <= wprod_ref_r;
      sum_bnd_r          <= wprod_bnd_r;
      sum_check_r        <= wprod_check_r;
      sum_present_r      <= wprod_present_r;
      sum_next_present_r <= wprod_next_present_r;
      sum_next_phase_r   <= wprod_next_phase_r;
    end
  end

  // ===========================================================================
  // Mean residual
  // ===========================================================================

  localparam int DIV_SIDE_W = 1 + PHASE_W + $bits(orm_cpr_bnd_t) + PHASE_W + 1 + 1 + PHASE_W;

  logic                          div_valid;
  logic signed  [    MEAN_W-1:0] div_mean;
  logic         [DIV_SIDE_W-1:0] div_side;
  logic                          div_has_ref;
  orm_phase_t                    div_ref;
  orm_cpr_bnd_t                  div_bnd;
  orm_phase_t                    div_check;
  logic                          div_present;
  logic                          div_next_present;
  orm_phase_t                    div_next_phase;

  orm_cpr_div #(
      .SIDE_W(DIV_SIDE_W)
  ) u_div (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_valid_r),
      .i_num(sum_a_r),
      .i_den(sum_b_r),
      .i_side({
        sum_has_ref_r,
        sum_ref_r,
        sum_bnd_r,
        sum_check_r,
        sum_present_r,
        sum_next_present_r,
        sum_next_phase_r
      }),
      .o_valid(div_valid),
      .o_quot(div_mean),
      .o_side(div_side)
  );

  assign {div_has_ref, div_ref, div_bnd, div_check, div_present, div_next_present, div_next_phase} =
      div_side;

  logic unused_side;
  assign unused_side = ^{div_bnd.bank, div_bnd.mid, div_bnd.fill, set};

  // ===========================================================================
  // Smoothed phase
  // ===========================================================================

  // Without a usable boundary in the window the phase of the previous boundary
  // is held, and a stream's first boundary starts from zero.
  orm_phase_t last_phase_r;
  orm_phase_t phase;

  always_comb begin
    if (div_has_ref) begin
      phase = div_ref + orm_phase_t'(div_mean);
    end else if (div_bnd.start) begin
      phase = '0;
    end else begin
      phase = last_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_valid) begin
      last_phase_r <= phase;
      o_rec <= '{
          virt: div_bnd.virt,
          start: div_bnd.start,
          present: div_present,
          phase: phase,
          check: div_check,
          next_present: div_next_present,
          next_phase: div_next_phase
      };
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  // k = the centre of the window is smoothed once the window has shifted,
  // unless it is a filler
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r       <= 1'b0;
      res_valid_r   <= 1'b0;
      wprod_valid_r <= 1'b0;
      sum_valid_r   <= 1'b0;
      o_valid       <= 1'b0;
    end else begin
      shift_r       <= i_valid;
      res_valid_r   <= shift_r && filled_r[CENTER] && !window_r[CENTER].bnd.fill;
      wprod_valid_r <= res_valid_r;
      sum_valid_r   <= wprod_valid_r;
      o_valid       <= div_valid;
    end
  end

endmodule
