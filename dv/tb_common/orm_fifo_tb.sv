// =============================================================================
// orm_fifo_tb.sv : FIFO bench, three depths
// =============================================================================

module orm_fifo_tb;
  import orm_tb_common_pkg::*;

  localparam string TEST = "common_fifo";
  localparam int unsigned WATCHDOG = 200_000;

  logic              clk;
  logic        [2:0] done;
  int unsigned       cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Configurations
  // ===========================================================================

  orm_fifo_check #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (31)
  ) u_depth1 (
      .i_clk (clk),
      .o_done(done[0])
  );

  orm_fifo_check #(
      .WIDTH(16),
      .DEPTH(4),
      .SEED (32)
  ) u_depth4 (
      .i_clk (clk),
      .o_done(done[1])
  );

  orm_fifo_check #(
      .WIDTH(5),
      .DEPTH(5),
      .SEED (33)
  ) u_depth5 (
      .i_clk (clk),
      .o_done(done[2])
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
