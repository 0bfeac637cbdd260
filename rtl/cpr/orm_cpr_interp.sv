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

  localparam int PROD_W = PHASE_W + INTERP_W + 1;
  localparam int DRIFT_SHIFT = 2;

  typedef logic signed [PHASE_W-1:0] fine_t;

  // ===========================================================================
  // Boundary phases of the unit
  // ===========================================================================

  orm_phase_t          last_phase_r;
  logic                last_present_r;
  fine_t               track_r;
  orm_phase_t          unit_base_r;
  fine_t               unit_fine_r;
  logic          [1:0] unit_quadrant_r;
  logic                unit_flushed_r;
  orm_cpr_unit_t       unit_info_r;

  logic                first;
  logic                segment;
  logic                fixed;
  orm_phase_t          step;
  orm_phase_t          offset_this;
  orm_phase_t          offset_next;
  logic          [1:0] quadrant_this;
  logic          [1:0] quadrant_next;
  logic                near_this;
  logic                near_next;
  logic                candidate;
  logic                slip;
  fine_t               fine;
  logic          [1:0] quadrant;
  orm_phase_t          base;
  orm_cpr_unit_t       info;
  logic                flushed;

  assign first = i_valid && i_word.tag.first;
  assign segment = !i_word.tag.pre;

  // a preamble inside a stream shares boundary 127 with the segment before it
  assign o_pop = first && (segment || i_word.start);
  assign fixed = i_word.start || i_word.tag.pre;

  // step and its quadrant offsets from the predicted track
  assign step = i_rec.phase - last_phase_r;
  assign offset_this = step - orm_phase_t'(track_r) + orm_phase_t'(1 << (QUARTER_W - 1));
  assign offset_next = i_rec.next_phase - last_phase_r - orm_phase_t'({track_r, 1'b0}) +
      orm_phase_t'(1 << (QUARTER_W - 1));
  assign quadrant_this = offset_this[PHASE_W-1-:2];
  assign quadrant_next = offset_next[PHASE_W-1-:2];

  // within 22.5 degrees (this boundary) or 33.75 degrees (next boundary) of a
  // whole quarter turn off the track
  assign near_this = offset_this[QUARTER_W-1] ^ offset_this[QUARTER_W-2];
  assign near_next = (offset_next[QUARTER_W-1-:3] != 3'b000) &&
      (offset_next[QUARTER_W-1-:3] != 3'b111);

  logic unused_offset;
  assign unused_offset = ^{offset_this[QUARTER_W-3:0], offset_next[QUARTER_W-4:0]};

  // a quarter-turn step is a slip only when the next boundary confirms it
  assign candidate = !fixed && (quadrant_this != 2'd0) && near_this;
  assign slip = candidate && i_word.tag.good && i_rec.next_present && near_next &&
      (quadrant_next == quadrant_this);
  assign quadrant = slip ? quadrant_this : 2'd0;
  assign fine = fixed ? '0 : fine_t'(step - {quadrant, QUARTER_W'(0)});

  always_comb begin
    if (i_word.start) begin
      base = i_rec.phase;
    end else begin
      base = last_phase_r;
    end
  end

  assign flushed = first ? i_flushed : unit_flushed_r;

  // The phase test sets the check phase against the predicted track. Its
  // quadrant change is taken off at the report, out of this path.
  orm_phase_t track_err;
  logic       track_test;

  assign track_test = segment && !i_word.start && i_rec.present;
  assign track_err  = i_rec.check - last_phase_r - orm_phase_t'(track_r);

  always_comb begin
    info.slip      = slip;
    info.checked   = i_rec.present;
    info.track     = track_test;
    info.quadrant  = quadrant;
    info.track_err = track_test ? track_err : '0;
  end

  // ===========================================================================
  // Drift for the fine frequency loop
  // ===========================================================================

  // Sent as the segment's first beat is read, well before its rotation, to
  // keep the frequency loop delay short.
  logic drift_usable;
  logic track_usable;

  assign drift_usable = first && i_word.live && segment && !i_word.start &&
      (i_word.tag.seg != '0) && !i_flushed && !candidate && last_present_r && i_rec.present;
  assign track_usable = first && segment && !i_word.start && i_word.tag.good && !candidate &&
      last_present_r && i_rec.present;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drift_valid <= 1'b0;
    end else begin
      o_drift_valid <= drift_usable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drift_usable) begin
      o_drift       <= fine;
      o_drift_seg   <= i_word.tag.seg;
      o_drift_epoch <= i_word.tag.epoch;
      o_drift_good  <= i_word.tag.good;
    end
  end

  // ===========================================================================
  // Track drift
  // ===========================================================================

  // Updated on the clock after the unit's first beat, long before the next
  // unit's first beat is read.
  logic                    track_clear_r;
  logic                    track_update_r;
  fine_t                   track_fine_r;
  logic signed [PHASE_W:0] track_diff;

  assign track_diff = (PHASE_W + 1)'(track_fine_r) - (PHASE_W + 1)'(track_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_clear_r  <= 1'b0;
      track_update_r <= 1'b0;
    end else begin
      track_clear_r  <= first && i_word.start;
      track_update_r <= track_usable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_usable) begin
      track_fine_r <= fine;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= '0;
    end else if (track_clear_r) begin
      track_r <= '0;
    end else if (track_update_r) begin
      track_r <= track_r + fine_t'(track_diff >>> DRIFT_SHIFT);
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
      word.tag.good = i_word.tag.good && !flushed && !i_word.orphan;
      beat_word_r <= word;
      if (i_word.orphan) begin
        beat_base_r     <= '0;
        beat_fine_r     <= '0;
        beat_quadrant_r <= '0;
        beat_info_r     <= '0;
      end else begin
        beat_base_r     <= first ? base : unit_base_r;
        beat_fine_r     <= first ? fine : unit_fine_r;
        beat_quadrant_r <= first ? quadrant : unit_quadrant_r;
        beat_info_r     <= first ? info : unit_info_r;
      end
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
  assign unused_word = ^{
    i_rec.virt, i_rec.start, weight_word_r.live, weight_word_r.start, weight_word_r.orphan
  };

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
