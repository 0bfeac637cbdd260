// =============================================================================
// orm_ram_tb.sv : RAM wrapper bench, flop and macro shapes
// =============================================================================

module orm_ram_tb;
  import orm_tb_common_pkg::*;

  localparam string TEST = "common_ram";
  localparam int unsigned WATCHDOG = 100_000;

  // Macro numbers of the wrappers' candidate lists
  localparam int FLOPS = -1;
  localparam int SP_64X256 = 0;
  localparam int SP_128X64 = 1;
  localparam int SP_256X32 = 2;
  localparam int RF_32X46 = 0;
  localparam int RF_64X64 = 1;
  localparam int RF_128X64 = 2;

  localparam int SP_SHAPES = 5;
  localparam int RF_SHAPES = 7;

  logic                                  clk;
  logic        [SP_SHAPES+RF_SHAPES-1:0] done;
  int unsigned                           cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Single-port shapes
  // ===========================================================================

  orm_ram_sp_check #(
      .WORDS       (48),
      .WIDTH       (192),
      .EXPECT_MACRO(SP_128X64),
      .SEED        (51)
  ) u_sp_48x192 (
      .i_clk (clk),
      .o_done(done[0])
  );

  orm_ram_sp_check #(
      .WORDS       (200),
      .WIDTH       (40),
      .EXPECT_MACRO(SP_128X64),
      .SEED        (52)
  ) u_sp_200x40 (
      .i_clk (clk),
      .o_done(done[1])
  );

  orm_ram_sp_check #(
      .WORDS       (256),
      .WIDTH       (20),
      .EXPECT_MACRO(SP_256X32),
      .SEED        (53)
  ) u_sp_256x20 (
      .i_clk (clk),
      .o_done(done[2])
  );

  orm_ram_sp_check #(
      .WORDS       (64),
      .WIDTH       (250),
      .EXPECT_MACRO(SP_64X256),
      .SEED        (54)
  ) u_sp_64x250 (
      .i_clk (clk),
      .o_done(done[3])
  );

  orm_ram_sp_check #(
      .WORDS       (32),
      .WIDTH       (64),
      .EXPECT_MACRO(FLOPS),
      .SEED        (55)
  ) u_sp_32x64 (
      .i_clk (clk),
      .o_done(done[4])
  );

  // ===========================================================================
  // 1R1W shapes
  // ===========================================================================

  orm_ram_1r1w_check #(
      .WORDS       (120),
      .WIDTH       (384),
      .EXPECT_MACRO(RF_128X64),
      .SEED        (61)
  ) u_rf_120x384 (
      .i_clk (clk),
      .o_done(done[5])
  );

  orm_ram_1r1w_check #(
      .WORDS       (48),
      .WIDTH       (384),
      .EXPECT_MACRO(RF_64X64),
      .SEED        (62)
  ) u_rf_48x384 (
      .i_clk (clk),
      .o_done(done[6])
  );

  orm_ram_1r1w_check #(
      .WORDS       (40),
      .WIDTH       (704),
      .EXPECT_MACRO(RF_64X64),
      .SEED        (63)
  ) u_rf_40x704 (
      .i_clk (clk),
      .o_done(done[7])
  );

  orm_ram_1r1w_check #(
      .WORDS       (480),
      .WIDTH       (96),
      .EXPECT_MACRO(RF_128X64),
      .SEED        (64)
  ) u_rf_480x96 (
      .i_clk (clk),
      .o_done(done[8])
  );

  orm_ram_1r1w_check #(
      .WORDS       (96),
      .WIDTH       (64),
      .EXPECT_MACRO(RF_128X64),
      .SEED        (65)
  ) u_rf_96x64 (
      .i_clk (clk),
      .o_done(done[9])
  );

  orm_ram_1r1w_check #(
      .WORDS       (32),
      .WIDTH       (140),
      .EXPECT_MACRO(RF_32X46),
      .SEED        (66)
  ) u_rf_32x140 (
      .i_clk (clk),
      .o_done(done[10])
  );

  orm_ram_1r1w_check #(
      .WORDS       (16),
      .WIDTH       (48),
      .EXPECT_MACRO(FLOPS),
      .SEED        (67)
  ) u_rf_16x48 (
      .i_clk (clk),
      .o_done(done[11])
  );

  // ===========================================================================
  // End and watchdog
  // ===========================================================================

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (&done) begin
      $display("PASS %s", TEST);
      $finish;
    end
    if (cycle >= WATCHDOG) begin
      tb_fail(TEST, $sformatf("watchdog after %0d clocks, done %b", cycle, done));
    end
  end

endmodule
