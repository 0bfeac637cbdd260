// =============================================================================
// orm_bcjr_engine.sv : four-dimension detector engine with shared control
// =============================================================================

module orm_bcjr_engine
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_wr_valid,
    input  orm_bcjr_beat_t                 i_wr_beat,
    input  orm_tag_t                       i_wr_tag,
    output logic                           o_free,
    input  logic                           i_ld_valid,
    input  logic             [GROUP_W-1:0] i_ld_group,
    input  orm_bcjr_setup_t  [NUM_DIM-1:0] i_ld_setup,
    input  orm_bcjr_vgroup_t [NUM_DIM-1:0] i_ld_vconst,
    output logic                           o_done,
    input  logic                           i_rd_valid,
    input  logic             [ BEAT_W-1:0] i_rd_beat,
    output orm_symm_vec_t    [NUM_DIM-1:0] o_rd_symm,
    output orm_tag_t                       o_rd_tag
);

  // ===========================================================================
  // Input queues, one a dimension, one block per segment
  // ===========================================================================

  // The queues share one write and read sequence, so their flags agree.
  orm_bcjr_dim_beat_t [NUM_DIM-1:0] wr_dim_beat;
  orm_bcjr_dim_beat_t [NUM_DIM-1:0] fwd_data;
  orm_bcjr_dim_beat_t [NUM_DIM-1:0] bwd_data;
  logic               [NUM_DIM-1:0] dim_full;
  logic               [NUM_DIM-1:0] dim_ready;
  logic                             queue_full;
  logic                             block_ready;
  logic               [ BEAT_W-1:0] fwd_word;
  logic               [ BEAT_W-1:0] bwd_word;
  logic                             release_block;

  always_comb begin
    for (int d = 0; d < NUM_DIM; d++) begin
      for (int m = 0; m < SYM_PER_CLK; m++) begin
        wr_dim_beat[d][m] = (d % 2 == 0) ? i_wr_beat[d/2][m].re : i_wr_beat[d/2][m].im;
      end
    end
  end

  for (genvar d = 0; d < NUM_DIM; d++) begin : g_queue
    orm_pp_queue #(
        .WIDTH($bits(orm_bcjr_dim_beat_t)),
        .DEPTH(SEG_BEATS)
    ) u_queue (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_wr_valid      (i_wr_valid),
        .i_wr_data       (wr_dim_beat[d]),
        .o_wr_full       (dim_full[d]),
        .o_rd_ready_block(dim_ready[d]),
        .i_rd_addr_a     (fwd_word),
        .o_rd_data_a     (fwd_data[d]),
        .i_rd_addr_b     (bwd_word),
        .o_rd_data_b     (bwd_data[d]),
        .i_rd_release    (release_block)
    );
  end

  assign queue_full  = |dim_full;
  assign block_ready = &dim_ready;

  // ===========================================================================
  // Tags, two blocks like the queue
  // ===========================================================================

  orm_tag_t [       1:0][SEG_BEATS-1:0] tag_r;
  logic                                 tag_wr_block_r;
  logic     [BEAT_W-1:0]                tag_wr_beat_r;
  logic                                 run_block_r;
  logic                                 out_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_wr_block_r <= 1'b0;
      tag_wr_beat_r  <= '0;
    end else if (i_wr_valid) begin
      if (tag_wr_beat_r == BEAT_W'(SEG_BEATS - 1)) begin
        tag_wr_beat_r  <= '0;
        tag_wr_block_r <= !tag_wr_block_r;
      end else begin
        tag_wr_beat_r <= tag_wr_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      tag_r[tag_wr_block_r][tag_wr_beat_r] <= i_wr_tag;
    end
  end

  assign o_rd_tag = (i_rd_beat <= LAST_BEAT) ? tag_r[out_block_r][i_rd_beat] : '0;

  // ===========================================================================
  // Run control
  // ===========================================================================

  logic               run_r;
  logic [COUNT_W-1:0] count_r;
  logic               run_last;
  logic               start;

  assign run_last = run_r && (count_r == COUNT_W'(RUN_LAST));
  assign start    = block_ready && (!run_r || run_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      count_r     <= '0;
      run_block_r <= 1'b0;
      out_block_r <= 1'b0;
    end else begin
      if (start) begin
        run_r       <= 1'b1;
        count_r     <= '0;
        run_block_r <= !run_block_r;
      end else if (run_last) begin
        run_r <= 1'b0;
      end else if (run_r) begin
        count_r <= count_r + 1'b1;
      end
      if (run_last) begin
        out_block_r <= !run_block_r;
      end
    end
  end

  assign o_done        = run_last;
  assign release_block = run_r && (count_r == COUNT_W'(READ_STEPS - 1));
  assign o_free        = !queue_full && (run_r ? (count_r >= COUNT_W'(FREE_COUNT)) : !block_ready);

  // ===========================================================================
  // Sample read, forward from step 0 and backward from step 95
  // ===========================================================================

  logic [STEP_W-1:0] fwd_step;
  logic [STEP_W-1:0] bwd_step;
  logic              reading;

  assign reading  = run_r && (count_r < COUNT_W'(READ_STEPS));
  assign fwd_step = STEP_W'(count_r);
  assign bwd_step = STEP_W'(SEG_SYM - 1) - STEP_W'(count_r);
  assign fwd_word = reading ? orm_bcjr_beat_of(fwd_step) : '0;
  assign bwd_word = reading ? orm_bcjr_beat_of(bwd_step) : '0;

  // Each product of the branch metrics reads its own copy of the sample,
  // because one register drove every multiplier of a recursion and missed
  // the clock. keep stops synthesis from merging the equal copies.
  (* keep *)orm_bcjr_samples_t [NUM_DIM-1:0] fwd_sample_r;
  (* keep *)orm_bcjr_samples_t [NUM_DIM-1:0] bwd_sample_r;

  always_ff @(posedge i_clk) begin
    if (reading) begin
      for (int d = 0; d < NUM_DIM; d++) begin
        for (int c = 0; c < SAMPLE_COPIES; c++) begin
          fwd_sample_r[d][c] <= fwd_data[d][orm_bcjr_symbol_of(fwd_step)];
          bwd_sample_r[d][c] <= bwd_data[d][orm_bcjr_symbol_of(bwd_step)];
        end
      end
    end
  end

  // ===========================================================================
  // Dimensions
  // ===========================================================================

  orm_symm_vec_t [NUM_DIM-1:0] rd_symm;

  for (genvar d = 0; d < NUM_DIM; d++) begin : g_dim
    orm_bcjr_dim u_dim (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ld_valid  (i_ld_valid),
        .i_ld_group  (i_ld_group),
        .i_ld_setup  (i_ld_setup[d]),
        .i_ld_vconst (i_ld_vconst[d]),
        .i_run       (run_r),
        .i_count     (count_r),
        .i_fwd_sample(fwd_sample_r[d]),
        .i_bwd_sample(bwd_sample_r[d]),
        .i_done      (o_done),
        .i_rd_valid  (i_rd_valid),
        .i_rd_beat   (i_rd_beat),
        .o_rd_symm   (rd_symm[d])
    );
  end

  assign o_rd_symm = rd_symm;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic setup_loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_loaded_r <= 1'b0;
    end else if (i_ld_valid && (i_ld_group == GROUP_W'(GEN_GROUPS - 1))) begin
      setup_loaded_r <= 1'b1;
    end else if (run_r && count_r == '0) begin
      setup_loaded_r <= 1'b0;
    end
  end

  // A run must start the clock its block completes, or the fixed latency
  // and the output order are lost.
  ap_start_on_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    block_ready && !(run_r && count_r < COUNT_W'(READ_STEPS)) |-> start)
  else $error("orm_bcjr_engine: complete block waits for the engine");

  ap_setup_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && count_r == '0 |-> setup_loaded_r)
  else $error("orm_bcjr_engine: run starts before its setup is loaded");

  ap_setup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ld_valid |-> !run_r || count_r >= COUNT_W'(SETUP_BUSY))
  else $error("orm_bcjr_engine: setup loaded while the run uses it");

  ap_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !queue_full)
  else $error("orm_bcjr_engine: write to a full queue");

  ap_queues_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dim_full == '0 || dim_full == '1) && (dim_ready == '0 || dim_ready == '1))
  else $error("orm_bcjr_engine: dimension queues out of step");

  ap_tag_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr_tag.beat == tag_wr_beat_r)
  else $error("orm_bcjr_engine: tag beat out of step with the queue");

  ap_read_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_beat <= LAST_BEAT)
  else $error("orm_bcjr_engine: tag read beyond the last beat");

  ap_read_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> i_rd_valid && i_rd_beat == '0)
  else $error("orm_bcjr_engine: collector did not start on the done pulse");
`endif

endmodule
