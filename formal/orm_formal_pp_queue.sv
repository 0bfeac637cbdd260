// =============================================================================
// orm_formal_pp_queue.sv : block order proof of orm_pp_queue
// =============================================================================

module orm_formal_pp_queue #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_wr_valid,
    input logic [$clog2(DEPTH)-1:0] i_rd_addr_a,
    input logic [$clog2(DEPTH)-1:0] i_rd_addr_b,
    input logic                     i_rd_release
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              wr_full;
  logic              rd_ready_block;
  logic [ WIDTH-1:0] wr_data_r;
  logic [ WIDTH-1:0] rd_data_a;
  logic [ WIDTH-1:0] rd_data_b;
  logic [ WIDTH-1:0] rd_base_r;
  logic [       1:0] filled_r;
  logic [       1:0] released_r;
  logic [ADDR_W-1:0] fill_addr_r;
  logic              reset_seen_r = 1'b0;
  logic              running_r;

  orm_pp_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr_valid      (i_wr_valid),
      .i_wr_data       (wr_data_r),
      .o_wr_full       (wr_full),
      .o_rd_ready_block(rd_ready_block),
      .i_rd_addr_a     (i_rd_addr_a),
      .o_rd_data_a     (rd_data_a),
      .i_rd_addr_b     (i_rd_addr_b),
      .o_rd_data_b     (rd_data_b),
      .i_rd_release    (i_rd_release)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Words carry their own running count, so a block read back names itself.
  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    running_r    <= i_rst_n;
    if (!i_rst_n) begin
      wr_data_r   <= '0;
      rd_base_r   <= '0;
      filled_r    <= '0;
      released_r  <= '0;
      fill_addr_r <= '0;
    end else begin
      if (i_wr_valid && !wr_full) begin
        wr_data_r   <= wr_data_r + 1'b1;
        fill_addr_r <= (fill_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : fill_addr_r + 1'b1;
        if (fill_addr_r == ADDR_W'(DEPTH - 1)) begin
          filled_r <= filled_r + 1'b1;
        end
      end
      if (i_rd_release && rd_ready_block) begin
        rd_base_r  <= rd_base_r + WIDTH'(DEPTH);
        released_r <= released_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (reset_seen_r) begin
      assume (!(i_wr_valid && wr_full));
      assume (!(i_rd_release && !rd_ready_block));
      assume (i_rd_addr_a < ADDR_W'(DEPTH));
      assume (i_rd_addr_b < ADDR_W'(DEPTH));
    end
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assert (rd_ready_block == (filled_r != released_r));
      // The full flag is held for one clock after reset.
      if (running_r) begin
        assert (wr_full == (2'(filled_r - released_r) == 2'd2));
      end
      assert (2'(filled_r - released_r) <= 2'd2);
      if (rd_ready_block) begin
        assert (rd_data_a == rd_base_r + WIDTH'(i_rd_addr_a));
        assert (rd_data_b == rd_base_r + WIDTH'(i_rd_addr_b));
      end
    end
  end

endmodule
