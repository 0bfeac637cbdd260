// =============================================================================
// orm_fifo.sv : synchronous FIFO with flop storage
// =============================================================================

module orm_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_wr_valid,
    output logic               o_wr_ready,
    input  logic [  WIDTH-1:0] i_wr_data,
    output logic               o_rd_valid,
    input  logic               i_rd_ready,
    output logic [  WIDTH-1:0] o_rd_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] mem_r      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               wr_ready_r;
  logic               rd_valid_r;
  logic               wr_fire;
  logic               rd_fire;

  assign wr_fire = i_wr_valid && wr_ready_r;
  assign rd_fire = rd_valid_r && i_rd_ready;

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      mem_r[wr_ptr_r] <= i_wr_data;
    end
  end

  assign o_rd_data = mem_r[rd_ptr_r];

  // ===========================================================================
  // Pointers and count
  // ===========================================================================

  always_comb begin
    count_nxt = count_r;
    if (wr_fire && !rd_fire) begin
      count_nxt = count_r + 1'b1;
    end else if (rd_fire && !wr_fire) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      count_r    <= '0;
      wr_ready_r <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      if (wr_fire) begin
        wr_ptr_r <= (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (rd_fire) begin
        rd_ptr_r <= (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r    <= count_nxt;
      wr_ready_r <= (count_nxt != FULL_COUNT);
      rd_valid_r <= (count_nxt != '0);
    end
  end

  assign o_wr_ready = wr_ready_r;
  assign o_rd_valid = rd_valid_r;
  assign o_count    = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH >= 1 && DEPTH >= 1)
    else $fatal(1, "orm_fifo: WIDTH and DEPTH must be 1 or more");
  end

  if (DEPTH < (1 << COUNT_W) - 1) begin : g_count_check
    ap_count_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
    else $error("orm_fifo: count above DEPTH");
  end

  ap_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> count_r < FULL_COUNT)
  else $error("orm_fifo: write into a full FIFO");

  ap_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_fire |-> count_r != '0)
  else $error("orm_fifo: read from an empty FIFO");

  ap_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_wr_ready == (count_r != FULL_COUNT)) && (o_rd_valid == (count_r != '0)))
  else $error("orm_fifo: flags disagree with the count");

  if (DEPTH < (1 << PTR_W)) begin : g_pointer_check
    ap_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_ptr_r <= LAST_PTR && rd_ptr_r <= LAST_PTR)
    else $error("orm_fifo: pointer beyond DEPTH");
  end

  ap_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ))
  else $error("orm_fifo: head word changed before it was read");

  ap_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_wr_ready, o_rd_valid, o_count}
  ))
  else $error("orm_fifo: unknown flag");
`endif

endmodule
