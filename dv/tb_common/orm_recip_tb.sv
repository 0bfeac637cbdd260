// =============================================================================
// orm_recip_tb.sv : reciprocal bench, four configurations
// =============================================================================

module orm_recip_tb;
  import orm_tb_common_pkg::*;

  localparam string TEST = "common_recip";
  localparam int unsigned WATCHDOG = 100_000;

  logic              clk;
  logic        [3:0] done;
  int unsigned       cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Configurations
  // ===========================================================================

  orm_recip_check #(
      .NAME      ("r32"),
      .IN_W      (32),
      .MANT_W    (16),
      .TABLE_BITS(8),
      .STEPS     (1),
      .SEED      (21)
  ) u_r32 (
      .i_clk (clk),
      .o_done(done[0])
  );

  orm_recip_check #(
      .NAME      ("r12"),
      .IN_W      (12),
      .MANT_W    (12),
      .TABLE_BITS(5),
      .STEPS     (2),
      .SEED      (22)
  ) u_r12 (
      .i_clk (clk),
      .o_done(done[1])
  );

  orm_recip_check #(
      .NAME      ("r10"),
      .IN_W      (10),
      .MANT_W    (16),
      .TABLE_BITS(8),
      .STEPS     (1),
      .SEED      (23)
  ) u_r10 (
      .i_clk (clk),
      .o_done(done[2])
  );

  orm_recip_check #(
      .NAME      ("r24"),
      .IN_W      (24),
      .MANT_W    (20),
      .TABLE_BITS(6),
      .STEPS     (2),
      .SEED      (24)
  ) u_r24 (
      .i_clk (clk),
      .o_done(done[3])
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
