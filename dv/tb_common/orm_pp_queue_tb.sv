// =============================================================================
// orm_pp_queue_tb.sv : ping-pong queue bench, three block sizes
// =============================================================================

module orm_pp_queue_tb;
  import orm_tb_common_pkg::*;

  localparam string TEST = "common_pp_queue";
  localparam int unsigned WATCHDOG = 400_000;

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

  orm_pp_queue_check #(
      .WIDTH (12),
      .DEPTH (96),
      .SEED  (41),
      .BLOCKS(60)
  ) u_bcjr (
      .i_clk (clk),
      .o_done(done[0])
  );

  orm_pp_queue_check #(
      .WIDTH (8),
      .DEPTH (5),
      .SEED  (42),
      .BLOCKS(400)
  ) u_depth5 (
      .i_clk (clk),
      .o_done(done[1])
  );

  orm_pp_queue_check #(
      .WIDTH (3),
      .DEPTH (1),
      .SEED  (43),
      .BLOCKS(400)
  ) u_depth1 (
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
