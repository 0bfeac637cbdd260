// =============================================================================
// orm_bcjr_dim.sv : one dimension of an engine
// =============================================================================

module orm_bcjr_dim
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_ld_valid,
    input  logic              [GROUP_W-1:0] i_ld_group,
    input  orm_bcjr_setup_t                 i_ld_setup,
    input  orm_bcjr_vgroup_t                i_ld_vconst,
    input  logic                            i_run,
    input  logic              [COUNT_W-1:0] i_count,
    input  orm_bcjr_samples_t               i_fwd_sample,
    input  orm_bcjr_samples_t               i_bwd_sample,
    input  logic                            i_done,
    input  logic                            i_rd_valid,
    input  logic              [ BEAT_W-1:0] i_rd_beat,
    output orm_symm_vec_t                   o_rd_symm
);

  // ===========================================================================
  // Segment setup
  // ===========================================================================

  orm_bcjr_setup_t  setup_r;
  orm_bcjr_vtable_t vconst_r;

  always_ff @(posedge i_clk) begin
    if (i_ld_valid) begin
      setup_r <= i_ld_setup;
      for (int k = 0; k < GEN_PER_CLK; k++) begin
        vconst_r[GEN_PER_CLK*i_ld_group+k] <= i_ld_vconst[k];
      end
    end
  end

  // ===========================================================================
  // Recursions
  // ===========================================================================

  orm_bcjr_word_t              fwd_stored;
  orm_bcjr_word_t              bwd_stored;
  logic                        fwd_wr_valid;
  logic                        bwd_wr_valid;
  logic           [STEP_W-1:0] fwd_wr_step;
  logic           [STEP_W-1:0] bwd_wr_step;
  orm_symm_t                   fwd_wr_symm;
  orm_symm_t                   bwd_wr_symm;

  orm_bcjr_rec #(
      .BACKWARD(1'b0)
  ) u_fwd (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_run     (i_run),
      .i_count   (i_count),
      .i_sample  (i_fwd_sample),
      .i_setup   (setup_r),
      .i_vconst  (vconst_r),
      .i_other   (bwd_stored),
      .o_stored  (fwd_stored),
      .o_wr_valid(fwd_wr_valid),
      .o_wr_step (fwd_wr_step),
      .o_wr_symm (fwd_wr_symm)
  );

  orm_bcjr_rec #(
      .BACKWARD(1'b1)
  ) u_bwd (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_run     (i_run),
      .i_count   (i_count),
      .i_sample  (i_bwd_sample),
      .i_setup   (setup_r),
      .i_vconst  (vconst_r),
      .i_other   (fwd_stored),
      .o_stored  (bwd_stored),
      .o_wr_valid(bwd_wr_valid),
      .o_wr_step (bwd_wr_step),
      .o_wr_symm (bwd_wr_symm)
  );

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  orm_symm_vec_t [SEG_BEATS-1:0] buffer_r;
  logic          [   BEAT_W-1:0] fwd_wr_beat;
  logic          [   BEAT_W-1:0] bwd_wr_beat;

  assign fwd_wr_beat = orm_bcjr_beat_of(fwd_wr_step);
  assign bwd_wr_beat = orm_bcjr_beat_of(bwd_wr_step);

  always_ff @(posedge i_clk) begin
    if (fwd_wr_valid) begin
      buffer_r[fwd_wr_beat][orm_bcjr_symbol_of(fwd_wr_step)] <= fwd_wr_symm;
    end
    if (bwd_wr_valid) begin
      buffer_r[bwd_wr_beat][orm_bcjr_symbol_of(bwd_wr_step)] <= bwd_wr_symm;
    end
  end

  assign o_rd_symm = (i_rd_beat <= LAST_BEAT) ? buffer_r[i_rd_beat] : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A beat is pending from the end of the run until the collector reads it.
  logic [SEG_BEATS-1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      if (i_done) begin
        pending_r <= '1;
      end
      if (i_rd_valid) begin
        pending_r[i_rd_beat] <= 1'b0;
      end
    end
  end

  ap_read_before_write_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_wr_valid |-> !pending_r[fwd_wr_beat])
  else $error("orm_bcjr_dim: output buffer beat overwritten before it was read");

  ap_read_before_write_bwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bwd_wr_valid |-> !pending_r[bwd_wr_beat])
  else $error("orm_bcjr_dim: output buffer beat overwritten before it was read");

  ap_read_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_beat <= LAST_BEAT)
  else $error("orm_bcjr_dim: output buffer read beyond the last beat");

  ap_read_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> pending_r[i_rd_beat])
  else $error("orm_bcjr_dim: output buffer beat read twice or before it was written");

  ap_done_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> pending_r == '0)
  else $error("orm_bcjr_dim: run ended before the previous one was read out");

  ap_steps_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_wr_valid && bwd_wr_valid |-> fwd_wr_step != bwd_wr_step)
  else $error("orm_bcjr_dim: both recursions wrote one step");
`endif

endmodule
