// =============================================================================
// orm_pp_queue.sv : two-block ping-pong queue with two read ports
// =============================================================================

module orm_pp_queue #(
    parameter  int WIDTH  = 12,
    parameter  int DEPTH  = 96,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_wr_valid,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic              o_wr_full,
    output logic              o_rd_ready_block,
    input  logic [ADDR_W-1:0] i_rd_addr_a,
    output logic [ WIDTH-1:0] o_rd_data_a,
    input  logic [ADDR_W-1:0] i_rd_addr_b,
    output logic [ WIDTH-1:0] o_rd_data_b,
    input  logic              i_rd_release
);

  localparam int BLOCKS = 2;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [1:0] LEVEL_EMPTY = 2'd0;
  localparam logic [1:0] LEVEL_FULL = 2'd2;

  logic [ WIDTH-1:0] block_r      [BLOCKS][DEPTH];
  logic              wr_block_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic              rd_block_r;
  logic [       1:0] level_r;
  logic [       1:0] level_nxt;
  logic              full_r;
  logic              wr_fire;
  logic              block_done;
  logic              release_fire;

  assign wr_fire      = i_wr_valid && !full_r;
  assign block_done   = wr_fire && (wr_addr_r == LAST_ADDR);
  assign release_fire = i_rd_release && (level_r != LEVEL_EMPTY);

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      block_r[wr_block_r][wr_addr_r] <= i_wr_data;
    end
  end

  // DEPTH need not be a power of two, so reads past it are guarded.
  assign o_rd_data_a = (i_rd_addr_a <= LAST_ADDR) ? block_r[rd_block_r][i_rd_addr_a] : '0;
  assign o_rd_data_b = (i_rd_addr_b <= LAST_ADDR) ? block_r[rd_block_r][i_rd_addr_b] : '0;

  // ===========================================================================
  // Block control
  // ===========================================================================

  always_comb begin
    level_nxt = level_r;
    if (block_done && !release_fire) begin
      level_nxt = level_r + 1'b1;
    end else if (release_fire && !block_done) begin
      level_nxt = level_r - 1'b1;
    end
  end

  // full_r is set by reset so that no word is taken before the first clock
  // after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_block_r <= 1'b0;
      wr_addr_r  <= '0;
      rd_block_r <= 1'b0;
      level_r    <= LEVEL_EMPTY;
      full_r     <= 1'b1;
    end else begin
      if (wr_fire) begin
        wr_addr_r <= block_done ? '0 : wr_addr_r + 1'b1;
      end
      if (block_done) begin
        wr_block_r <= !wr_block_r;
      end
      if (release_fire) begin
        rd_block_r <= !rd_block_r;
      end
      level_r <= level_nxt;
      full_r  <= (level_nxt == LEVEL_FULL);
    end
  end

  assign o_wr_full        = full_r;
  assign o_rd_ready_block = (level_r != LEVEL_EMPTY);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH >= 1 && DEPTH >= 1)
    else $fatal(1, "orm_pp_queue: WIDTH and DEPTH must be 1 or more");
  end

  // Block bookkeeping for the order checks
  logic        [BLOCKS-1:0] held_r;
  int unsigned              fill_tag_r      [BLOCKS];
  int unsigned              fill_count_r;
  int unsigned              release_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r          <= '0;
      fill_count_r    <= 0;
      release_count_r <= 0;
    end else begin
      if (block_done) begin
        held_r[wr_block_r]     <= 1'b1;
        fill_tag_r[wr_block_r] <= fill_count_r;
        fill_count_r           <= fill_count_r + 1;
      end
      if (release_fire) begin
        held_r[rd_block_r] <= 1'b0;
        release_count_r    <= release_count_r + 1;
      end
    end
  end

  ap_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !o_wr_full)
  else $error("orm_pp_queue: write while full");

  ap_no_release_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_release |-> o_rd_ready_block)
  else $error("orm_pp_queue: release with no block held");

  if (DEPTH < (1 << ADDR_W)) begin : g_addr_check
    ap_rd_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_ready_block |-> i_rd_addr_a < ADDR_W'(DEPTH) && i_rd_addr_b < ADDR_W'(DEPTH))
    else $error("orm_pp_queue: read address beyond DEPTH");
  end

  ap_level_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_FULL)
  else $error("orm_pp_queue: more than two blocks held");

  ap_level_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r == 2'(held_r[0]) + 2'(held_r[1]))
  else $error("orm_pp_queue: level disagrees with the held blocks");

  ap_write_free_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> !held_r[wr_block_r])
  else $error("orm_pp_queue: write into a block not yet released");

  ap_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_fire |-> held_r[rd_block_r] && (fill_tag_r[rd_block_r] == release_count_r))
  else $error("orm_pp_queue: block released out of fill order");

  ap_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_wr_full == (level_r == LEVEL_FULL)))
  else $error("orm_pp_queue: full flag disagrees with the level");

  ap_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_wr_full, o_rd_ready_block}
  ))
  else $error("orm_pp_queue: unknown flag");
`endif

endmodule
