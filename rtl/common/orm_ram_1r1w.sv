// =============================================================================
// orm_ram_1r1w.sv : one-read one-write RAM wrapper, flops or PDK macros
// =============================================================================

module orm_ram_1r1w #(
    parameter  int WORDS  = 120,
    parameter  int WIDTH  = 384,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int FLOP_BITS_MAX = 4096;

  // 1R1W register file macros of the PDK. Area includes the 2 um placement
  // halo on every side, in units of 0.01 um^2.
  localparam int MACROS = 3;
  localparam int MACRO_WORDS[MACROS] = '{32, 64, 128};
  localparam int MACRO_BITS[MACROS] = '{46, 64, 64};
  localparam int MACRO_AREA[MACROS] = '{20966, 39552, 46474};

  // Elaboration-time helpers, never built as logic
  function automatic int ceil_div(input int numerator, input int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int cheapest_macro();
    int best;
    int best_area;
    int area;
    best      = 0;
    best_area = 0;
    for (int macro = 0; macro < MACROS; macro++) begin
      area = ceil_div(WORDS, MACRO_WORDS[macro]) * ceil_div(WIDTH, MACRO_BITS[macro]) *
          MACRO_AREA[macro];
      if (macro == 0 || area < best_area) begin
        best      = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  logic write;
  assign write = i_wr_en && i_rst_n;

  if (WORDS * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem_r     [WORDS];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (write) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro

    // =========================================================================
    // Write buffer
    // =========================================================================

    // Every write is held one clock before it reaches the macro, and a read of
    // the held address takes the held word. The macro then never reads and
    // writes one address on the same edge, for which its library gives no
    // value.
    logic              held_valid_r;
    logic [ADDR_W-1:0] held_addr_r;
    logic [ WIDTH-1:0] held_data_r;
    logic              held_hit;
    logic              bypass_r;
    logic [ WIDTH-1:0] bypass_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_valid_r <= 1'b0;
      end else begin
        held_valid_r <= i_wr_en;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write) begin
        held_addr_r <= i_wr_addr;
        held_data_r <= i_wr_data;
      end
    end

    assign held_hit = held_valid_r && (held_addr_r == i_rd_addr);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        bypass_r <= held_hit;
      end
      if (i_rd_en && held_hit) begin
        bypass_data_r <= held_data_r;
      end
    end

    // =========================================================================
    // Macro tiles
    // =========================================================================

    localparam int MACRO = cheapest_macro();
    localparam int M_WORDS = MACRO_WORDS[MACRO];
    localparam int M_BITS = MACRO_BITS[MACRO];
    localparam int M_ADDR_W = $clog2(M_WORDS);
    localparam int ROWS = ceil_div(WORDS, M_WORDS);
    localparam int COLS = ceil_div(WIDTH, M_BITS);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*M_BITS-1:0] wr_word;
    logic [COLS*M_BITS-1:0] wr_mask;
    // The last column of tiles can be partly unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS*M_BITS-1:0] rd_word      [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */
    logic [   M_ADDR_W-1:0] tile_rd_addr;
    logic [   M_ADDR_W-1:0] tile_wr_addr;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row_r;

    assign wr_word      = (COLS * M_BITS)'(held_data_r);
    assign wr_mask      = '1;
    assign tile_rd_addr = M_ADDR_W'(i_rd_addr);
    assign tile_wr_addr = M_ADDR_W'(held_addr_r);

    if (ROWS > 1) begin : g_rows
      assign rd_row = i_rd_addr[ADDR_W-1:M_ADDR_W];
      assign wr_row = held_addr_r[ADDR_W-1:M_ADDR_W];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ren;
      logic tile_wen;
      assign tile_ren = i_rd_en && (rd_row == ROW_W'(r));
      assign tile_wen = held_valid_r && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_ren),
              .raddr_in (tile_rd_addr),
              .rdata_out(rd_word[r][c*M_BITS+:M_BITS]),
              .wclk     (i_clk),
              .wen_in   (tile_wen),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_word[c*M_BITS+:M_BITS]),
              .wmask_in (wr_mask[c*M_BITS+:M_BITS])
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_ren),
              .raddr_in (tile_rd_addr),
              .rdata_out(rd_word[r][c*M_BITS+:M_BITS]),
              .wclk     (i_clk),
              .wen_in   (tile_wen),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_word[c*M_BITS+:M_BITS]),
              .wmask_in (wr_mask[c*M_BITS+:M_BITS])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_ren),
              .raddr_in (tile_rd_addr),
              .rdata_out(rd_word[r][c*M_BITS+:M_BITS]),
              .wclk     (i_clk),
              .wen_in   (tile_wen),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_word[c*M_BITS+:M_BITS]),
              .wmask_in (wr_mask[c*M_BITS+:M_BITS])
          );
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    logic [WIDTH-1:0] rd_row_data;

    always_comb begin
      rd_row_data = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (rd_row_r == ROW_W'(r)) begin
          rd_row_data = rd_word[r][WIDTH-1:0];
        end
      end
    end

    assign o_rd_data = bypass_r ? bypass_data_r : rd_row_data;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WORDS >= 2 && WIDTH >= 1)
    else $fatal(1, "orm_ram_1r1w: WORDS must be 2 or more and WIDTH 1 or more");
  end

  if (WORDS < (1 << ADDR_W)) begin : g_range_check
    ap_rd_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_rd_addr < ADDR_W'(WORDS))
    else $error("orm_ram_1r1w: read address beyond WORDS");

    ap_wr_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> i_wr_addr < ADDR_W'(WORDS))
    else $error("orm_ram_1r1w: write address beyond WORDS");
  end

  ap_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rd_en, i_wr_en}))
  else $error("orm_ram_1r1w: unknown enable");

  ap_rd_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(i_rd_addr))
  else $error("orm_ram_1r1w: unknown read address");

  ap_wr_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(i_wr_addr))
  else $error("orm_ram_1r1w: unknown write address");
`endif

endmodule
