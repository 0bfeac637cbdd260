// =============================================================================
// orm_cpr_interp.sv : per-symbol phase between segment boundaries
// =============================================================================

module orm_cpr_interp
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  orm_cpr_word_t                   i_word,
    input  logic                            i_flushed,
    input  logic                            i_rec_valid,
    input  orm_cpr_rec_t                    i_rec,
    output logic                            o_pop,
    output logic                            o_valid,
    output orm_tag_t                        o_tag,
    output orm_sym_vec_t                    o_x,
    output orm_sym_vec_t                    o_y,
    output orm_phase_t    [SYM_PER_CLK-1:0] o_phase,
    output orm_cpr_unit_t                   o_unit,
    output logic                            o_drift_valid,
    output logic signed   [    PHASE_W-1:0] o_drift,
    output logic          [  SEG_IDX_W-1:0] o_drift_seg,
    output logic          [    EPOCH_W-1:0] o_drift_epoch,
    output logic                            o_drift_good
);

  localparam int PROD_W = RES_W + INTERP_W + 1;

  typedef logic signed [RES_W-1:0] fine_t;

  // ===========================================================================
  // Boundary phases of the unit
  // ===========================================================================

  orm_phase_t          last_phase_r;
  logic                last_present_r;
  orm_phase_t          unit_base_r;
  fine_t               unit_fine_r;
  logic          [1:0] unit_quadrant_r;
  logic                unit_flushed_r;
  orm_cpr_unit_t       unit_info_r;

  logic                first;
  logic                segment;
  logic                fixed;
  orm_phase_t          step;
  fine_t               fine;
  logic          [1:0] quadrant;
  orm_phase_t          base;
  orm_cpr_unit_t       info;
  logic                flushed;

  assign first    = i_valid && i_word.tag.first;
  assign segment  = !i_word.tag.pre;

  // a preamble inside a stream shares boundary 127 with the segment before it
  assign o_pop    = first && (segment || i_word.start);
  assign fixed    = i_word.start || i_word.tag.pre;

  assign step     = i_rec.phase - last_phase_r;
  assign fine     = fixed ? '0 : fine_t'(step);
  assign quadrant = fixed ? 2'd0 : 2'((step - orm_phase_t'(fine)) >> QUARTER_W);

  always_comb begin
    if (i_word.start) begin
      base = i_rec.phase;
    end else begin
      base = last_phase_r;
    end
  end

  assign flushed = first ? i_flushed : unit_flushed_r;

  always_comb begin
    info.slip = segment && !i_word.start && (quadrant != 2'd0);
  end

  // ===========================================================================
  // Drift for the fine frequency loop
  // ===========================================================================

  // Sent as the segment's first beat is read, well before its rotation, to
  // keep the frequency loop delay short.
  logic drift_usable;

  assign drift_usable = first && i_word.live && segment && !i_word.start &&
      (i_word.tag.seg != '0) && !i_flushed && (quadrant == 2'd0) && last_present_r &&
      i_rec.present;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drift_valid <= 1'b0;
    end else begin
      o_drift_valid <= drift_usable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drift_usable) begin
      o_drift       <= PHASE_W'(fine);
      o_drift_seg   <= i_word.tag.seg;
      o_drift_epoch <= i_word.tag.epoch;
      o_drift_good  <= i_word.tag.good;
    end
  end

  // ===========================================================================
  // Unit phases
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_phase_r   <= '0;
      last_present_r <= 1'b0;
    end else if (o_pop) begin
      last_phase_r   <= i_rec.phase;
      last_present_r <= i_rec.present;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first) begin
      unit_base_r     <= base;
      unit_fine_r     <= fine;
      unit_quadrant_r <= quadrant;
      unit_flushed_r  <= i_flushed;
      unit_info_r     <= info;
    end
  end

  // ===========================================================================
  // Beat with the phases of its unit
  // ===========================================================================

  logic                         beat_valid_r;
  orm_cpr_word_t                beat_word_r;
  orm_phase_t                   beat_base_r;
  fine_t                        beat_fine_r;
  logic          [         1:0] beat_quadrant_r;
  orm_cpr_unit_t                beat_info_r;
  logic          [INTERP_W-1:0] beat_weight_r   [SYM_PER_CLK];

  always_ff @(posedge i_clk) begin
    orm_cpr_word_t word;
    if (i_valid) begin
      word = i_word;
      word.tag.good = i_word.tag.good && !flushed;
      beat_word_r     <= word;
      beat_base_r     <= first ? base : unit_base_r;
      beat_fine_r     <= first ? fine : unit_fine_r;
      beat_quadrant_r <= first ? quadrant : unit_quadrant_r;
      beat_info_r     <= first ? info : unit_info_r;
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        beat_weight_r[lane] <= '0;
        for (int beat = 0; beat < SEG_BEATS; beat++) begin
          if (i_word.tag.beat == BEAT_W'(beat)) begin
            beat_weight_r[lane] <= orm_cpr_interp_weight(beat * SYM_PER_CLK + lane);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Fine step times the symbol weight
  // ===========================================================================

  logic                       weight_valid_r;
  orm_cpr_word_t              weight_word_r;
  orm_phase_t                 weight_base_r;
  logic          [       1:0] weight_quadrant_r;
  logic signed   [PROD_W-1:0] weight_prod_r     [SYM_PER_CLK];
  orm_cpr_unit_t              weight_info_r;

  logic                       unused_word;
  assign unused_word = ^{i_rec.virt, i_rec.start, weight_word_r.live, weight_word_r.start};

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        weight_prod_r[lane] <= PROD_W'(beat_fine_r) * PROD_W'(signed'({1'b0, beat_weight_r[lane]}));
      end
      weight_word_r     <= beat_word_r;
      weight_base_r     <= beat_base_r;
      weight_quadrant_r <= beat_quadrant_r;
      weight_info_r     <= beat_info_r;
    end
  end

  // ===========================================================================
  // Symbol phases
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    int symbol;
    logic signed [PROD_W-1:0] rounded;
    logic unused_rounded;
    if (weight_valid_r) begin
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        symbol = int'(weight_word_r.tag.beat) * SYM_PER_CLK + lane;
        rounded = (weight_prod_r[lane] + PROD_W'(1 << (INTERP_FRAC - 1))) >>> INTERP_FRAC;
        unused_rounded = ^rounded;
        o_phase[lane] <= weight_base_r + orm_phase_t'(rounded) +
            ((symbol >= HALF_SEG) ? {weight_quadrant_r, QUARTER_W'(0)} : '0);
      end
      o_tag  <= weight_word_r.tag;
      o_x    <= weight_word_r.x;
      o_y    <= weight_word_r.y;
      o_unit <= weight_info_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r   <= 1'b0;
      weight_valid_r <= 1'b0;
      o_valid        <= 1'b0;
    end else begin
      beat_valid_r   <= i_valid && i_word.live;
      weight_valid_r <= beat_valid_r;
      o_valid        <= weight_valid_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // every unit finds its boundary phases ready when its first beat is read
  ap_phase_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> i_rec_valid)
  else $error("orm_cpr_interp: boundary phase not ready at the first beat");
`endif

endmodule
