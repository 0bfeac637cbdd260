// =============================================================================
// orm_ram_sp.sv : single-port RAM wrapper, flops or PDK macros
// =============================================================================

module orm_ram_sp #(
    parameter  int WORDS  = 48,
    parameter  int WIDTH  = 192,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int FLOP_BITS_MAX = 4096;

  // One-port macros of the PDK. Area includes the 2 um placement halo on
  // every side, in units of 0.01 um^2.
  localparam int MACROS = 3;
  localparam int MACRO_WORDS[MACROS] = '{64, 128, 256};
  localparam int MACRO_BITS[MACROS] = '{256, 64, 32};
  localparam int MACRO_AREA[MACROS] = '{189230, 53043, 56856};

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

  logic access;
  assign access = i_en && i_rst_n;

  if (WORDS * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem_r     [WORDS];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (access) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wr_data;
        end else begin
          rd_data_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro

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
    // The last column of tiles can be partly unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS*M_BITS-1:0] rd_word   [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */
    logic [   M_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] rd_row_r;

    assign wr_word   = (COLS * M_BITS)'(i_wr_data);
    assign tile_addr = M_ADDR_W'(i_addr);

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:M_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;
      assign tile_ce = access && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wr_word[c*M_BITS+:M_BITS]),
              .rd_out (rd_word[r][c*M_BITS+:M_BITS])
          );
        end else if (MACRO == 1) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wr_word[c*M_BITS+:M_BITS]),
              .rd_out (rd_word[r][c*M_BITS+:M_BITS])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wr_word[c*M_BITS+:M_BITS]),
              .rd_out (rd_word[r][c*M_BITS+:M_BITS])
          );
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (access && !i_we) begin
        rd_row_r <= row;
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

    assign o_rd_data = rd_row_data;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WORDS >= 2 && WIDTH >= 1)
    else $fatal(1, "orm_ram_sp: WORDS must be 2 or more and WIDTH 1 or more");
  end

  if (WORDS < (1 << ADDR_W)) begin : g_range_check
    ap_addr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> i_addr < ADDR_W'(WORDS))
    else $error("orm_ram_sp: address beyond WORDS");
  end

  ap_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_en))
  else $error("orm_ram_sp: unknown enable");

  ap_access_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("orm_ram_sp: unknown write enable or address");
`endif

endmodule
