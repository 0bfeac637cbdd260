// =============================================================================
// orm_formal_cpr_ring_miter.sv : mutated orm_cpr ring against the sources
// =============================================================================

module orm_formal_cpr_ring_miter
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input orm_cfg_t           i_cfg,
    input logic               i_valid,
    input orm_tag_t           i_tag,
    input orm_sym_vec_t       i_x,
    input orm_sym_vec_t       i_y,
    input logic               i_stream_end,
    input orm_tgt_set_t [1:0] i_tgt_bank
);

  // The configuration below takes this instance from the sources.
  orm_cpr u_gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_valid         (i_valid),
      .i_tag           (i_tag),
      .i_x             (i_x),
      .i_y             (i_y),
      .i_stream_end    (i_stream_end),
      .i_tgt_bank      (i_tgt_bank),
      .o_valid         (),
      .o_tag           (),
      .o_x             (),
      .o_y             (),
      .o_phase         (),
      .o_rpt_valid     (),
      .o_rpt_seg       (),
      .o_rpt_epoch     (),
      .o_rpt_good      (),
      .o_drift_valid   (),
      .o_drift         (),
      .o_drift_seg     (),
      .o_drift_epoch   (),
      .o_drift_good    (),
      .o_slip          (),
      .o_pilot_valid   (),
      .o_pilot_fail    (),
      .o_pilot_mse     (),
      .o_rpt_phase     (),
      .o_pilot_err     (),
      .o_track_valid   (),
      .o_track_err     (),
      .o_err_energy    (),
      .o_ref_energy    (),
      .o_pre_valid     (),
      .o_pre_err_energy(),
      .o_pre_ref_energy()
  );

  orm_cpr u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_valid         (i_valid),
      .i_tag           (i_tag),
      .i_x             (i_x),
      .i_y             (i_y),
      .i_stream_end    (i_stream_end),
      .i_tgt_bank      (i_tgt_bank),
      .o_valid         (),
      .o_tag           (),
      .o_x             (),
      .o_y             (),
      .o_phase         (),
      .o_rpt_valid     (),
      .o_rpt_seg       (),
      .o_rpt_epoch     (),
      .o_rpt_good      (),
      .o_drift_valid   (),
      .o_drift         (),
      .o_drift_seg     (),
      .o_drift_epoch   (),
      .o_drift_good    (),
      .o_slip          (),
      .o_pilot_valid   (),
      .o_pilot_fail    (),
      .o_pilot_mse     (),
      .o_rpt_phase     (),
      .o_pilot_err     (),
      .o_track_valid   (),
      .o_track_err     (),
      .o_err_energy    (),
      .o_ref_energy    (),
      .o_pre_valid     (),
      .o_pre_err_energy(),
      .o_pre_ref_energy()
  );

  // ===========================================================================
  // Ring geometry
  // ===========================================================================

  // The mutated copy wraps from RING_WORDS - 2 to 0. The tiles are those of
  // the ring wrapper at the reduced size, whose generate names the hierarchical
  // references below follow, so another macro choice fails to elaborate.
  localparam int GOLD_WORDS   = RING_WORDS;
  localparam int MUTANT_WORDS = RING_WORDS - 1;
  localparam int TILE_WORDS   = 128;
  localparam int TILE_BITS    = 64;
  localparam int TILE_ADDR_W  = $clog2(TILE_WORDS);
  localparam int TILE_ROWS    = (RING_WORDS + TILE_WORDS - 1) / TILE_WORDS;
  localparam int TILE_COLS    = (WORD_W + TILE_BITS - 1) / TILE_BITS;
  localparam int ROW_W        = RING_ADDR_W - TILE_ADDR_W;

  typedef logic [RING_ADDR_W-1:0] addr_t;

  // distance from base forward to addr on a ring of words
  function automatic int distance(input addr_t base, input addr_t addr, input int words);
    return (addr >= base) ? int'(addr) - int'(base) : int'(addr) + words - int'(base);
  endfunction

  function automatic addr_t advance(input addr_t base, input int steps, input int words);
    int sum;
    sum = int'(base) + steps;
    return addr_t'((sum >= words) ? sum - words : sum);
  endfunction

  // ===========================================================================
  // Watched word
  // ===========================================================================

  // A free address of the sources' ring that never changes. Every lemma on
  // ring contents speaks of this one word, so the proof holds for each word.
  addr_t watch_r;

  always_ff @(posedge i_clk) begin
    watch_r <= watch_r;
  end

  logic  first_r = 1'b1;
  logic  read_seen_r = 1'b0;
  addr_t last_read_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (u_gold.read) begin
      read_seen_r <= 1'b1;
      last_read_r <= u_gold.rd_ptr_r;
    end
  end

  int    occupancy;
  int    watch_distance;
  logic  watch_live;
  addr_t mutant_watch;

  assign occupancy      = int'(u_gold.occ_r);
  assign watch_distance = distance(u_gold.rd_ptr_r, watch_r, GOLD_WORDS);
  assign watch_live     = watch_distance < occupancy;

  // on the first clock both copies hold one power-up state, address for address
  assign mutant_watch = first_r ? watch_r : advance(
      u_mutant.rd_ptr_r, watch_distance, MUTANT_WORDS
  );

  // ===========================================================================
  // Ring word at an address, write buffer included
  // ===========================================================================

  logic [TILE_ADDR_W-1:0] gold_line;
  logic [TILE_ADDR_W-1:0] mutant_line;
  logic [  TILE_BITS-1:0] gold_tile  [TILE_ROWS][TILE_COLS];
  logic [  TILE_BITS-1:0] mutant_tile[TILE_ROWS][TILE_COLS];

  assign gold_line   = watch_r[TILE_ADDR_W-1:0];
  assign mutant_line = mutant_watch[TILE_ADDR_W-1:0];

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
    for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
      assign gold_tile[row][col] =
          u_gold.u_ring.g_macro.g_row[row].g_col[col].g_128x64.u_macro.mem[gold_line];
      assign mutant_tile[row][col] =
          u_mutant.u_ring.g_macro.g_row[row].g_col[col].g_128x64.u_macro.mem[mutant_line];
    end
  end

  logic [TILE_COLS*TILE_BITS-1:0] gold_row;
  logic [TILE_COLS*TILE_BITS-1:0] mutant_row;
  logic [             WORD_W-1:0] gold_word;
  logic [             WORD_W-1:0] mutant_word;

  always_comb begin
    gold_row   = '0;
    mutant_row = '0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      for (int col = 0; col < TILE_COLS; col++) begin
        if (watch_r[RING_ADDR_W-1:TILE_ADDR_W] == ROW_W'(row)) begin
          gold_row[col*TILE_BITS+:TILE_BITS] = gold_tile[row][col];
        end
        if (mutant_watch[RING_ADDR_W-1:TILE_ADDR_W] == ROW_W'(row)) begin
          mutant_row[col*TILE_BITS+:TILE_BITS] = mutant_tile[row][col];
        end
      end
    end
  end

  // a write held in the wrapper is not yet in its macro
  assign gold_word = (u_gold.u_ring.g_macro.held_valid_r &&
                      u_gold.u_ring.g_macro.held_addr_r == watch_r) ?
      u_gold.u_ring.g_macro.held_data_r : gold_row[WORD_W-1:0];

  assign mutant_word = (u_mutant.u_ring.g_macro.held_valid_r &&
                        u_mutant.u_ring.g_macro.held_addr_r == mutant_watch) ?
      u_mutant.u_ring.g_macro.held_data_r : mutant_row[WORD_W-1:0];

  // ===========================================================================
  // Register groups of both copies
  // ===========================================================================

  logic same_control;
  logic same_read_data;

  // every register of the stream control, and the signals that leave the ring
  always_comb begin
    same_control = 1'b1;
    same_control &= (u_gold.in_valid_r == u_mutant.in_valid_r);
    same_control &= (u_gold.in_end_r == u_mutant.in_end_r);
    same_control &= (u_gold.in_tag_r == u_mutant.in_tag_r);
    same_control &= (u_gold.in_x_r == u_mutant.in_x_r);
    same_control &= (u_gold.in_y_r == u_mutant.in_y_r);
    same_control &= (u_gold.have_prev_r == u_mutant.have_prev_r);
    same_control &= (u_gold.prev_pos_r == u_mutant.prev_pos_r);
    same_control &= (u_gold.prev_last_r == u_mutant.prev_last_r);
    same_control &= (u_gold.prev_epoch_r == u_mutant.prev_epoch_r);
    same_control &= (u_gold.ended_r == u_mutant.ended_r);
    same_control &= (u_gold.drain_r == u_mutant.drain_r);
    same_control &= (u_gold.idle_r == u_mutant.idle_r);
    same_control &= (u_gold.pending_r == u_mutant.pending_r);
    same_control &= (u_gold.orphan_r == u_mutant.orphan_r);
    same_control &= (u_gold.occ_r == u_mutant.occ_r);
    same_control &= (u_gold.end_valid_r == u_mutant.end_valid_r);
    same_control &= (u_gold.rd_valid_r == u_mutant.rd_valid_r);
    same_control &= (u_gold.rd_flushed_r == u_mutant.rd_flushed_r);
    same_control &= (u_gold.u_ring.g_macro.held_valid_r == u_mutant.u_ring.g_macro.held_valid_r);
    same_control &= (u_gold.u_ring.g_macro.held_data_r == u_mutant.u_ring.g_macro.held_data_r);
  end

  assign same_read_data = (u_gold.rd_word == u_mutant.rd_word);

  // ===========================================================================
  // Power-up state
  // ===========================================================================

  // Both copies start from one state and are reset on the first clock. Before
  // that reset the pointers hold any value, where the two rings have no
  // relation.
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (same_control && same_read_data);
      assume (u_gold.wr_ptr_r == u_mutant.wr_ptr_r);
      assume (u_gold.rd_ptr_r == u_mutant.rd_ptr_r);
      assume (u_gold.last_live_r == u_mutant.last_live_r);
      assume (u_gold.end_ptr_r == u_mutant.end_ptr_r);
      assume (u_gold.u_ring.g_macro.held_addr_r == u_mutant.u_ring.g_macro.held_addr_r);
      assume (gold_word == mutant_word);
    end
  end

  // ===========================================================================
  // Outputs of the ring, then the lemmas of the induction
  // ===========================================================================

  int gold_write_distance;
  int mutant_write_distance;
  int gold_live_distance;
  int mutant_live_distance;
  int gold_end_distance;
  int mutant_end_distance;

  assign gold_write_distance   = distance(u_gold.rd_ptr_r, u_gold.wr_ptr_r, GOLD_WORDS);
  assign mutant_write_distance = distance(u_mutant.rd_ptr_r, u_mutant.wr_ptr_r, MUTANT_WORDS);
  assign gold_live_distance    = distance(u_gold.rd_ptr_r, u_gold.last_live_r, GOLD_WORDS);
  assign mutant_live_distance  = distance(u_mutant.rd_ptr_r, u_mutant.last_live_r, MUTANT_WORDS);
  assign gold_end_distance     = distance(u_gold.rd_ptr_r, u_gold.end_ptr_r, GOLD_WORDS);
  assign mutant_end_distance   = distance(u_mutant.rd_ptr_r, u_mutant.end_ptr_r, MUTANT_WORDS);

  always_comb begin
    assert (same_control);
    assert (!read_seen_r || last_read_r != watch_r || same_read_data);
    assert (read_seen_r || same_read_data);

    if (!first_r) begin
      // pointers within their rings, the write pointer one occupancy ahead
      assert (occupancy <= DELAY);
      assert (int'(u_gold.rd_ptr_r) < GOLD_WORDS && int'(u_gold.wr_ptr_r) < GOLD_WORDS);
      assert (int'(u_mutant.rd_ptr_r) < MUTANT_WORDS && int'(u_mutant.wr_ptr_r) < MUTANT_WORDS);
      assert (gold_write_distance == occupancy && mutant_write_distance == occupancy);

      // the last live word and the first word after a stream end
      assert (!u_gold.pending_r || (int'(u_gold.last_live_r) < GOLD_WORDS &&
          int'(u_mutant.last_live_r) < MUTANT_WORDS &&
          gold_live_distance == mutant_live_distance && gold_live_distance < occupancy));
      assert (!u_gold.end_valid_r || (int'(u_gold.end_ptr_r) < GOLD_WORDS &&
          int'(u_mutant.end_ptr_r) < MUTANT_WORDS &&
          gold_end_distance == mutant_end_distance && gold_end_distance <= occupancy));

      // the watched word while it is live
      assert (int'(watch_r) >= GOLD_WORDS || !watch_live || gold_word == mutant_word);
    end
  end

endmodule

// verilog_format: off
config orm_formal_cpr_ring_miter_cfg;
  design work.orm_formal_cpr_ring_miter;
  default liblist work;
  instance orm_formal_cpr_ring_miter.u_gold liblist gold work;
endconfig
// verilog_format: on
