// =============================================================================
// orm_formal_ram_sp_set.sv : orm_ram_sp at every shape in use
// =============================================================================

module orm_formal_ram_sp_set
  import orm_bcjr_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [5:0] i_en,
    input  logic [5:0] i_we,
    input  logic [7:0] i_addr   [6],
    input  logic [WORD_W-1:0] i_data_store,
    input  logic [191:0] i_data_48x192,
    input  logic [ 39:0] i_data_200x40,
    input  logic [ 19:0] i_data_256x20,
    input  logic [249:0] i_data_64x250,
    input  logic [ 63:0] i_data_32x64,
    output logic [WORD_W-1:0] o_data_store,
    output logic [191:0] o_data_48x192,
    output logic [ 39:0] o_data_200x40,
    output logic [ 19:0] o_data_256x20,
    output logic [249:0] o_data_64x250,
    output logic [ 63:0] o_data_32x64
);

  // Detector store of orm_bcjr_rec
  orm_ram_sp #(
      .WORDS(STORE_WORDS),
      .WIDTH(WORD_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_en[0]),
      .i_we     (i_we[0]),
      .i_addr   ($clog2(STORE_WORDS)'(i_addr[0])),
      .i_wr_data(i_data_store),
      .o_rd_data(o_data_store)
  );

  // Shapes of the unit test
  orm_ram_sp #(
      .WORDS(48),
      .WIDTH(192)
  ) u_48x192 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_en[1]),
      .i_we     (i_we[1]),
      .i_addr   (6'(i_addr[1])),
      .i_wr_data(i_data_48x192),
      .o_rd_data(o_data_48x192)
  );

  orm_ram_sp #(
      .WORDS(200),
      .WIDTH(40)
  ) u_200x40 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_en[2]),
      .i_we     (i_we[2]),
      .i_addr   (i_addr[2]),
      .i_wr_data(i_data_200x40),
      .o_rd_data(o_data_200x40)
  );

  orm_ram_sp #(
      .WORDS(256),
      .WIDTH(20)
  ) u_256x20 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_en[3]),
      .i_we     (i_we[3]),
      .i_addr   (i_addr[3]),
      .i_wr_data(i_data_256x20),
      .o_rd_data(o_data_256x20)
  );

  orm_ram_sp #(
      .WORDS(64),
      .WIDTH(250)
  ) u_64x250 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_en[4]),
      .i_we     (i_we[4]),
      .i_addr   (6'(i_addr[4])),
      .i_wr_data(i_data_64x250),
      .o_rd_data(o_data_64x250)
  );

  orm_ram_sp #(
      .WORDS(32),
      .WIDTH(64)
  ) u_32x64 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_en[5]),
      .i_we     (i_we[5]),
      .i_addr   (5'(i_addr[5])),
      .i_wr_data(i_data_32x64),
      .o_rd_data(o_data_32x64)
  );

endmodule
