// =============================================================================
// orm_bcjr_collect.sv : in-order read-out of the engine output buffers
// =============================================================================

module orm_bcjr_collect
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic          [ENGINES_PER_DIM-1:0]              i_done,
    input  orm_symm_vec_t [ENGINES_PER_DIM-1:0][NUM_DIM-1:0] i_symm,
    input  orm_tag_t      [ENGINES_PER_DIM-1:0]              i_tag,
    output logic          [ENGINES_PER_DIM-1:0]              o_rd_valid,
    output logic          [         BEAT_W-1:0]              o_rd_beat,
    output logic                                             o_valid,
    output orm_tag_t                                         o_tag,
    output orm_symm_vec_t [        NUM_DIM-1:0]              o_symm
);

  // ===========================================================================
  // Read sequence
  // ===========================================================================

  // Runs have one fixed length, so done pulses come in dispatch order and at
  // least SEG_BEATS clocks apart.
  logic                active_r;
  logic [ENGINE_W-1:0] engine_r;
  logic [  BEAT_W-1:0] beat_r;
  logic [ENGINE_W-1:0] done_engine;

  always_comb begin
    done_engine = '0;
    for (int k = 0; k < ENGINES_PER_DIM; k++) begin
      if (i_done[k]) begin
        done_engine = ENGINE_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      engine_r <= '0;
      beat_r   <= '0;
    end else if (|i_done) begin
      active_r <= 1'b1;
      engine_r <= done_engine;
      beat_r   <= '0;
    end else if (active_r) begin
      beat_r   <= beat_r + 1'b1;
      active_r <= (beat_r != LAST_BEAT);
    end
  end

  always_comb begin
    o_rd_valid           = '0;
    o_rd_valid[engine_r] = active_r;
  end

  assign o_rd_beat = beat_r;

  // ===========================================================================
  // Output register
  // ===========================================================================

  orm_tag_t                    engine_tag;
  orm_symm_vec_t [NUM_DIM-1:0] engine_symm;

  assign engine_tag  = (engine_r <= LAST_ENGINE) ? i_tag[engine_r] : '0;
  assign engine_symm = (engine_r <= LAST_ENGINE) ? i_symm[engine_r] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active_r) begin
      o_tag  <= engine_tag;
      o_symm <= engine_symm;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_done_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_done))
  else $error("orm_bcjr_collect: two engines done at once");

  ap_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_done |-> !active_r || beat_r == LAST_BEAT)
  else $error("orm_bcjr_collect: engine done while another is read out");

  ap_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    engine_r <= LAST_ENGINE && (!active_r || beat_r <= LAST_BEAT))
  else $error("orm_bcjr_collect: read beyond the last engine or beat");
`endif

endmodule
