// =============================================================================
// orm_bcjr.sv : max-log-MAP detector array, dispatcher and collector
// =============================================================================

module orm_bcjr
  import orm_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  orm_tag_t                    i_tag,
    input  orm_sym_vec_t  [NUM_POL-1:0] i_sym,
    input  orm_tgt_set_t  [        1:0] i_tgt_bank,
    output logic                        o_valid,
    output orm_tag_t                    o_tag,
    output orm_symm_vec_t [NUM_DIM-1:0] o_symm,
    output orm_dec_vec_t  [NUM_DIM-1:0] o_dec,
    output logic                        o_drop,
    output logic          [       15:0] o_drop_count
);

  import orm_bcjr_pkg::*;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic           in_valid_r;
  orm_tag_t       in_tag_r;
  orm_bcjr_beat_t in_beat_r;
  orm_tgt_set_t   in_tgt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_tag_r  <= i_tag;
      in_beat_r <= i_sym;
      in_tgt_r  <= i_tgt_bank[i_tag.epoch[0]];
    end
  end

  // ===========================================================================
  // Dispatch and setup load
  // ===========================================================================

  logic [ENGINES_PER_DIM-1:0] free;
  logic [ENGINES_PER_DIM-1:0] wr_valid;
  logic                       capture;
  logic                       load_start;
  logic [       ENGINE_W-1:0] engine;

  orm_bcjr_dispatch u_dispatch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (in_valid_r),
      .i_pre       (in_tag_r.pre),
      .i_first     (in_tag_r.first),
      .i_last      (in_tag_r.last),
      .i_beat      (in_tag_r.beat),
      .i_free      (free),
      .o_wr_valid  (wr_valid),
      .o_capture   (capture),
      .o_load_start(load_start),
      .o_engine    (engine),
      .o_drop      (o_drop),
      .o_drop_count(o_drop_count)
  );

  logic             [ENGINES_PER_DIM-1:0] ld_valid;
  logic             [        GROUP_W-1:0] ld_group;
  orm_bcjr_setup_t  [        NUM_DIM-1:0] ld_setup;
  orm_bcjr_vgroup_t [        NUM_DIM-1:0] ld_vconst;

  orm_bcjr_load u_load (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_capture  (capture),
      .i_tgt      (in_tgt_r),
      .i_hist     (in_tag_r.hist),
      .i_pilots   (in_tag_r.pilots),
      .i_start    (load_start),
      .i_engine   (engine),
      .o_ld_valid (ld_valid),
      .o_ld_group (ld_group),
      .o_ld_setup (ld_setup),
      .o_ld_vconst(ld_vconst)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================

  logic          [ENGINES_PER_DIM-1:0]              done;
  logic          [ENGINES_PER_DIM-1:0]              rd_valid;
  logic          [         BEAT_W-1:0]              rd_beat;
  orm_symm_vec_t [ENGINES_PER_DIM-1:0][NUM_DIM-1:0] rd_symm;
  orm_tag_t      [ENGINES_PER_DIM-1:0]              rd_tag;

  for (genvar k = 0; k < ENGINES_PER_DIM; k++) begin : g_engine
    orm_bcjr_engine u_engine (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_wr_valid (wr_valid[k]),
        .i_wr_beat  (in_beat_r),
        .i_wr_tag   (in_tag_r),
        .o_free     (free[k]),
        .i_ld_valid (ld_valid[k]),
        .i_ld_group (ld_group),
        .i_ld_setup (ld_setup),
        .i_ld_vconst(ld_vconst),
        .o_done     (done[k]),
        .i_rd_valid (rd_valid[k]),
        .i_rd_beat  (rd_beat),
        .o_rd_symm  (rd_symm[k]),
        .o_rd_tag   (rd_tag[k])
    );
  end

  // ===========================================================================
  // Collector
  // ===========================================================================

  orm_bcjr_collect u_collect (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_done    (done),
      .i_symm    (rd_symm),
      .i_tag     (rd_tag),
      .o_rd_valid(rd_valid),
      .o_rd_beat (rd_beat),
      .o_valid   (o_valid),
      .o_tag     (o_tag),
      .o_symm    (o_symm)
  );

  // ===========================================================================
  // Hard decisions
  // ===========================================================================

  // Metrics are costs, so the decision is the smallest. A tie goes to the
  // lower level, because each compare keeps its left operand when equal.
  function automatic orm_level_t smallest(input orm_symm_t symm);
    orm_level_t low_pair;
    orm_level_t high_pair;
    low_pair  = (symm[LEVEL_M3] <= symm[LEVEL_M1]) ? LEVEL_M3 : LEVEL_M1;
    high_pair = (symm[LEVEL_P1] <= symm[LEVEL_P3]) ? LEVEL_P1 : LEVEL_P3;
    return (symm[low_pair] <= symm[high_pair]) ? low_pair : high_pair;
  endfunction

  always_comb begin
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        o_dec[dim][lane] = smallest(o_symm[dim][lane]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Clocks from a segment's last input beat to its first output beat
  localparam int LATENCY = RUN_LAST + 5;

  logic                       seg_last;
  logic                       out_first;
  logic        [ENGINE_W-1:0] out_engine_r;
  logic                       out_open_r;
  logic        [  BEAT_W-1:0] out_beat_r;
  int unsigned                outstanding_r;

  assign seg_last  = in_valid_r && !in_tag_r.pre && in_tag_r.last && |wr_valid;
  assign out_first = o_valid && o_tag.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 0;
      out_open_r    <= 1'b0;
    end else begin
      outstanding_r <= outstanding_r + (seg_last ? 1 : 0) - (out_first ? 1 : 0);
      out_open_r    <= o_valid && !o_tag.last;
    end
    out_beat_r <= o_tag.beat;
    for (int k = 0; k < ENGINES_PER_DIM; k++) begin
      if (rd_valid[k] && rd_beat == '0) begin
        out_engine_r <= ENGINE_W'(k);
      end
    end
  end

  // verilog_format: off
  property p_leaves_in_order;
    logic [ENGINE_W-1:0] sent_to;
    @(posedge i_clk) disable iff (!i_rst_n)
    (seg_last, sent_to = engine) |-> ##(LATENCY - 1) out_first && out_engine_r == sent_to;
  endproperty
  // verilog_format: on

  ap_leaves_in_order :
  assert property (p_leaves_in_order)
  else $error("orm_bcjr: segment did not leave its engine in order after %0d clocks", LATENCY);

  ap_leaves_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_first |-> outstanding_r > 0)
  else $error("orm_bcjr: segment left that was never dispatched");

  ap_output_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_open_r |-> o_valid && o_tag.beat == out_beat_r + 1'b1)
  else $error("orm_bcjr: output segment not back to back");

  ap_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= 2 * ENGINES_PER_DIM)
  else $error("orm_bcjr: more segments in flight than engines can hold");
`endif

endmodule
