// =============================================================================
// orm_bcjr_load.sv : per-segment target constants for the engines
// =============================================================================

module orm_bcjr_load
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_capture,   // first beat of a segment
    input  orm_tgt_set_t                           i_tgt,       // bank of the segment's epoch
    input  orm_hist_t        [        NUM_POL-1:0] i_hist,
    input  orm_pilot_run_t   [        NUM_POL-1:0] i_pilots,
    input  logic                                   i_start,     // beat LOAD_BEAT, not dropped
    input  logic             [       ENGINE_W-1:0] i_engine,
    output logic             [ENGINES_PER_DIM-1:0] o_ld_valid,
    output logic             [        GROUP_W-1:0] o_ld_group,
    output orm_bcjr_setup_t  [        NUM_DIM-1:0] o_ld_setup,
    output orm_bcjr_vgroup_t [        NUM_DIM-1:0] o_ld_vconst
);

  // ===========================================================================
  // Capture at the first beat
  // ===========================================================================

  orm_bcjr_taps_t  [NUM_DIM-1:0] taps;
  orm_bcjr_setup_t [NUM_DIM-1:0] setup_nxt;
  orm_bcjr_taps_t  [NUM_DIM-1:0] taps_r;
  orm_bcjr_setup_t [NUM_DIM-1:0] setup_r;

  function automatic orm_level_t corner_level(input orm_corner_t corner, input int dim);
    return orm_corner_level((dim % 2 == 0) ? corner.i_neg : corner.q_neg);
  endfunction

  always_comb begin
    for (int d = 0; d < NUM_DIM; d++) begin
      orm_hist_t      hist;
      orm_pilot_run_t pilots;
      hist = i_hist[d/2];
      pilots = i_pilots[d/2];

      taps[d][0] = i_tgt.dim[d].h[0];
      taps[d][1] = i_tgt.dim[d].h[1];
      taps[d][2] = i_tgt.three_tap ? i_tgt.dim[d].h[2] : '0;
      setup_nxt[d].sh = '0;
      setup_nxt[d].scale = i_tgt.dim[d].scale;

      setup_nxt[d].start_state = {corner_level(hist[1], d), corner_level(hist[0], d)};
      setup_nxt[d].end_state = {corner_level(pilots[2], d), corner_level(pilots[1], d)};
      for (int k = 0; k < PILOT_SYM; k++) begin
        setup_nxt[d].pilot[k] = corner_level(pilots[k], d);
      end
    end
  end

  // S H[i] is formed a clock after the capture, each tap from its own copy
  // of the scale, because the product missed the clock behind the capture.
  (* keep *) logic [NUM_DIM-1:0][TGT_TAPS-1:0][SCALE_W-1:0] tap_scale_r;
  orm_bcjr_sh_t [NUM_DIM-1:0][TGT_TAPS-1:0] sh_r;

  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      taps_r  <= taps;
      setup_r <= setup_nxt;
      for (int d = 0; d < NUM_DIM; d++) begin
        tap_scale_r[d] <= {TGT_TAPS{i_tgt.dim[d].scale}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DIM; d++) begin
      for (int i = 0; i < TGT_TAPS; i++) begin
        sh_r[d][i] <= SH_W'(signed'({1'b0, tap_scale_r[d][i]}) * taps_r[d][i]);
      end
    end
  end

  // Each lane multiplies by its own copy of the scale, because one shared
  // register drove over a hundred multiplier inputs a bit and missed the
  // clock. keep stops synthesis from merging the equal copies. They load a
  // clock after the capture, before the first group reaches stage 3.
  (* keep *) logic [NUM_DIM-1:0][GEN_PER_CLK-1:0][SCALE_W-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DIM; d++) begin
      for (int k = 0; k < GEN_PER_CLK; k++) begin
        scale_r[d][k] <= setup_r[d].scale;
      end
    end
  end

  // ===========================================================================
  // Group sequence
  // ===========================================================================

  logic                active_r;
  logic [ GROUP_W-1:0] group_r;
  logic [ENGINE_W-1:0] engine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      group_r  <= '0;
      engine_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      group_r  <= '0;
      engine_r <= i_engine;
    end else if (active_r) begin
      group_r  <= group_r + 1'b1;
      active_r <= (group_r != GROUP_W'(GEN_GROUPS - 1));
    end
  end

  // ===========================================================================
  // Stage 1: target outputs YH of the group
  // ===========================================================================

  orm_bcjr_yh_t [NUM_DIM-1:0][GEN_PER_CLK-1:0] yh_nxt;
  orm_bcjr_yh_t [NUM_DIM-1:0][GEN_PER_CLK-1:0] yh_r;

  always_comb begin
    for (int k = 0; k < GEN_PER_CLK; k++) begin
      int branch;
      int newest;
      int previous;
      int oldest;
      branch   = GEN_PER_CLK * int'(group_r) + k;
      newest   = branch / NUM_STATES;
      previous = (branch / PAM_LEVELS) % PAM_LEVELS;
      oldest   = branch % PAM_LEVELS;
      for (int d = 0; d < NUM_DIM; d++) begin
        orm_bcjr_yh_t newest_term;
        orm_bcjr_yh_t previous_term;
        orm_bcjr_yh_t oldest_term;
        newest_term   = YH_W'(taps_r[d][0] * orm_bcjr_level(newest));
        previous_term = YH_W'(taps_r[d][1] * orm_bcjr_level(previous));
        oldest_term   = YH_W'(taps_r[d][2] * orm_bcjr_level(oldest));
        yh_nxt[d][k]  = newest_term + previous_term + oldest_term;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    yh_r <= yh_nxt;
  end

  // ===========================================================================
  // Stage 2: YH^2
  // ===========================================================================

  logic [NUM_DIM-1:0][GEN_PER_CLK-1:0][YHSQ_W-1:0] yhsq_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DIM; d++) begin
      for (int k = 0; k < GEN_PER_CLK; k++) begin
        yhsq_r[d][k] <= YHSQ_W'(yh_r[d][k] * yh_r[d][k]);
      end
    end
  end

  // ===========================================================================
  // Stage 3: S YH^2 as tile products
  // ===========================================================================

  // Four slices of S times two halves of YH^2 keep every product narrow, so
  // no select line of a multiplier spans the whole of YH^2.
  localparam int SLICES = 4;
  localparam int SLICE_W = SCALE_W / SLICES;
  localparam int YHSQ_LOW_W = (YHSQ_W + 1) / 2;
  localparam int YHSQ_HIGH_W = YHSQ_W - YHSQ_LOW_W;

  logic [NUM_DIM-1:0][GEN_PER_CLK-1:0][SLICES-1:0][ SLICE_W+YHSQ_LOW_W-1:0] low_r;
  logic [NUM_DIM-1:0][GEN_PER_CLK-1:0][SLICES-1:0][SLICE_W+YHSQ_HIGH_W-1:0] high_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DIM; d++) begin
      for (int k = 0; k < GEN_PER_CLK; k++) begin
        for (int j = 0; j < SLICES; j++) begin
          low_r[d][k][j]  <= scale_r[d][k][j*SLICE_W+:SLICE_W] * yhsq_r[d][k][YHSQ_LOW_W-1:0];
          high_r[d][k][j] <= scale_r[d][k][j*SLICE_W+:SLICE_W] * yhsq_r[d][k][YHSQ_W-1:YHSQ_LOW_W];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4: tiles and the rounding half summed
  // ===========================================================================

  orm_bcjr_vgroup_t [NUM_DIM-1:0] vconst_nxt;

  always_comb begin
    for (int d = 0; d < NUM_DIM; d++) begin
      for (int k = 0; k < GEN_PER_CLK; k++) begin
        vconst_nxt[d][k] = BM_HALF;
        for (int j = 0; j < SLICES; j++) begin
          vconst_nxt[d][k] = vconst_nxt[d][k] + (VCONST_W'(low_r[d][k][j]) << (j * SLICE_W))
                           + (VCONST_W'(high_r[d][k][j]) << (j * SLICE_W + YHSQ_LOW_W));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_ld_vconst <= vconst_nxt;
    for (int d = 0; d < NUM_DIM; d++) begin
      o_ld_setup[d]    <= setup_r[d];
      o_ld_setup[d].sh <= sh_r[d];
    end
  end

  // ===========================================================================
  // Valid and group, delayed with the data
  // ===========================================================================

  localparam int PIPE = LOAD_LAT - 1;

  logic [PIPE-1:0]               valid_pipe_r;
  logic [PIPE-1:0][ GROUP_W-1:0] group_pipe_r;
  logic [PIPE-1:0][ENGINE_W-1:0] engine_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[PIPE-2:0], active_r};
    end
  end

  always_ff @(posedge i_clk) begin
    group_pipe_r  <= {group_pipe_r[PIPE-2:0], group_r};
    engine_pipe_r <= {engine_pipe_r[PIPE-2:0], engine_r};
  end

  always_comb begin
    o_ld_valid = '0;
    o_ld_valid[engine_pipe_r[PIPE-1]] = valid_pipe_r[PIPE-1];
  end

  assign o_ld_group = group_pipe_r[PIPE-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The last group reads the captured set one clock before its output.
  ap_capture_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_capture |-> !active_r && valid_pipe_r[PIPE-2:0] == '0)
  else $error("orm_bcjr_load: target captured while constants are still computed");

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r)
  else $error("orm_bcjr_load: start while busy");
`endif

endmodule
