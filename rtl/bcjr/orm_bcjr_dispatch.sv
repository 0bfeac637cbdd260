// =============================================================================
// orm_bcjr_dispatch.sv : round-robin segment dispatch with whole-segment drop
// =============================================================================

module orm_bcjr_dispatch
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic                       i_pre,
    input  logic                       i_first,
    input  logic                       i_last,
    input  logic [         BEAT_W-1:0] i_beat,
    input  logic [ENGINES_PER_DIM-1:0] i_free,
    output logic [ENGINES_PER_DIM-1:0] o_wr_valid,
    output logic                       o_capture,
    output logic                       o_load_start,
    output logic [       ENGINE_W-1:0] o_engine,
    output logic                       o_drop,
    output logic [               15:0] o_drop_count
);

  // ===========================================================================
  // Engine choice at the first beat
  // ===========================================================================

  logic                seg_beat;
  logic                seg_first;
  logic                dropped;
  logic [ENGINE_W-1:0] next_r;
  logic [ENGINE_W-1:0] engine_r;
  logic                dropped_r;
  logic                next_free;

  // The engine count need not be a power of two, so the read is guarded.
  assign next_free = (next_r <= LAST_ENGINE) && i_free[next_r];

  assign seg_beat  = i_valid && !i_pre;
  assign seg_first = seg_beat && i_first;
  assign o_engine  = seg_first ? next_r : engine_r;
  assign dropped   = seg_first ? !next_free : dropped_r;

  // The pointer moves on every segment, dropped or not.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r    <= '0;
      engine_r  <= '0;
      dropped_r <= 1'b0;
    end else if (seg_first) begin
      next_r    <= (next_r == LAST_ENGINE) ? '0 : next_r + 1'b1;
      engine_r  <= next_r;
      dropped_r <= !next_free;
    end
  end

  always_comb begin
    o_wr_valid           = '0;
    o_wr_valid[o_engine] = seg_beat && !dropped;
  end

  assign o_capture    = seg_first;
  assign o_load_start = seg_beat && !dropped && (i_beat == BEAT_W'(LOAD_BEAT));

  // ===========================================================================
  // Drop pulse and count
  // ===========================================================================

  logic        drop_r;
  logic [15:0] drop_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r       <= 1'b0;
      drop_count_r <= '0;
    end else begin
      drop_r <= seg_first && dropped;
      if (seg_first && dropped && (drop_count_r != '1)) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  assign o_drop       = drop_r;
  assign o_drop_count = drop_count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic              in_segment_r;
  logic [BEAT_W-1:0] expect_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_segment_r  <= 1'b0;
      expect_beat_r <= '0;
    end else if (seg_beat) begin
      in_segment_r  <= !i_last;
      expect_beat_r <= i_last ? '0 : i_beat + 1'b1;
    end
  end

  ap_engine_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_r <= LAST_ENGINE && engine_r <= LAST_ENGINE)
  else $error("orm_bcjr_dispatch: engine pointer beyond the last engine");

  // At full rate every engine is free again before its turn comes round.
  ap_engine_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_first |-> i_free[next_r])
  else $error("orm_bcjr_dispatch: engine %0d not free, segment dropped", $sampled(next_r));

  ap_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_beat |-> i_beat == expect_beat_r && i_first == !in_segment_r
      && i_last == (i_beat == BEAT_W'(SEG_BEATS - 1)))
  else $error("orm_bcjr_dispatch: segment beats out of order");

  ap_no_preamble_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_pre |-> !in_segment_r)
  else $error("orm_bcjr_dispatch: preamble beat inside a segment");
`endif

endmodule
