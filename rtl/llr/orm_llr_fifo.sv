// =============================================================================
// orm_llr_fifo.sv : output FIFO and AXI4-Stream master
// =============================================================================

module orm_llr_fifo
  import orm_pkg::*;
  import orm_llr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_wr_en,
    input  orm_llr_word_t                   i_wr_word,
    output logic          [ FIFO_CNT_W-1:0] o_held,
    output logic          [ FIFO_CNT_W-1:0] o_next_held,
    output logic                            o_axis_tvalid,
    input  logic                            i_axis_tready,
    output logic          [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic          [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                            o_axis_tlast,
    output logic          [     USER_W-1:0] o_axis_tuser
);

  localparam int ADDR_W = $clog2(FIFO_BEATS);
  localparam int OUT_CNT_W = 2;
  localparam int OUT_SLOTS = 2;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // held: written and not yet transferred; stored: still in the RAM
  logic [FIFO_CNT_W-1:0] held_r;
  logic [FIFO_CNT_W-1:0] held_nxt;
  logic [FIFO_CNT_W-1:0] stored_r;
  logic [    ADDR_W-1:0] wr_addr_r;
  logic [    ADDR_W-1:0] rd_addr_r;
  logic                  rd_en;
  logic                  pop;

  assign held_nxt = held_r + FIFO_CNT_W'(i_wr_en) - FIFO_CNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      stored_r  <= '0;
      wr_addr_r <= '0;
      rd_addr_r <= '0;
    end else begin
      held_r   <= held_nxt;
      stored_r <= stored_r + FIFO_CNT_W'(i_wr_en) - FIFO_CNT_W'(rd_en);
      if (i_wr_en) begin
        wr_addr_r <= next_addr(wr_addr_r);
      end
      if (rd_en) begin
        rd_addr_r <= next_addr(rd_addr_r);
      end
    end
  end

  assign o_held      = held_r;
  assign o_next_held = held_nxt;

  // ===========================================================================
  // RAM
  // ===========================================================================

  orm_llr_word_t rd_word;

  // A word becomes readable on the clock after its write, because stored_r
  // counts it only then. The RAM never reads an address on the clock it is
  // written.
  orm_ram_1r1w #(
      .WORDS(FIFO_BEATS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(rd_word),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_wr_word)
  );

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic                 out_valid_r;
  logic                 skid_valid_r;
  logic                 rd_pending_r;
  logic [OUT_CNT_W-1:0] out_count;

  assign pop = out_valid_r && i_axis_tready;
  assign out_count = OUT_CNT_W'(out_valid_r) + OUT_CNT_W'(skid_valid_r) +
                     OUT_CNT_W'(rd_pending_r) - OUT_CNT_W'(pop);
  assign rd_en = (stored_r != '0) && (out_count < OUT_CNT_W'(OUT_SLOTS));

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  logic                            out_free;
  orm_llr_word_t                   skid_word_r;
  orm_llr_word_t                   out_word;
  logic          [AXIS_DATA_W-1:0] out_data_r;
  logic          [AXIS_KEEP_W-1:0] out_keep_r;
  logic                            out_last_r;
  orm_llr_user_t                   out_user_r;

  assign out_free = !out_valid_r || pop;
  assign out_word = skid_valid_r ? skid_word_r : rd_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      rd_pending_r <= rd_en;
      if (out_free) begin
        out_valid_r  <= skid_valid_r || rd_pending_r;
        skid_valid_r <= skid_valid_r && rd_pending_r;
      end else if (rd_pending_r) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && (skid_valid_r || rd_pending_r)) begin
      out_data_r <= out_word.data;
      out_keep_r <= out_word.last ? LAST_KEEP : '1;
      out_last_r <= out_word.last;
      out_user_r <= out_word.user;
    end
    if (rd_pending_r && (!out_free || skid_valid_r)) begin
      skid_word_r <= rd_word;
    end
  end

  assign o_axis_tvalid = out_valid_r;
  assign o_axis_tdata  = out_data_r;
  assign o_axis_tkeep  = out_keep_r;
  assign o_axis_tlast  = out_last_r;
  assign o_axis_tuser  = out_user_r;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
    return (addr == ADDR_W'(FIFO_BEATS - 1)) ? '0 : addr + 1'b1;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid)
  else $error("orm_llr_fifo: TVALID dropped before a transfer");

  ap_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid && !i_axis_tready |=>
      $stable(
      {o_axis_tdata, o_axis_tkeep, o_axis_tlast, o_axis_tuser}
  ))
  else $error("orm_llr_fifo: payload changed while TVALID and not TREADY");

  ap_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_axis_tvalid)
  else $error("orm_llr_fifo: TVALID after a reset clock");

  ap_tvalid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_axis_tvalid))
  else $error("orm_llr_fifo: TVALID unknown");

  ap_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r <= FIFO_CNT_W'(FIFO_BEATS) && stored_r <= held_r)
  else $error("orm_llr_fifo: occupancy out of bounds");

  ap_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en |-> held_r < FIFO_CNT_W'(FIFO_BEATS))
  else $error("orm_llr_fifo: write into a full FIFO");

  ap_skid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_pending_r && !out_free |-> !skid_valid_r)
  else $error("orm_llr_fifo: output buffer overrun");
`endif

endmodule
