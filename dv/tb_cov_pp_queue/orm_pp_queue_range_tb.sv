// =============================================================================
// orm_pp_queue_range_tb.sv : ping-pong queue reads past DEPTH
// =============================================================================

module orm_pp_queue_range_tb;
  import orm_tb_common_pkg::*;

  localparam string TEST = "common_pp_queue_range";
  localparam int unsigned WATCHDOG = 20_000;

  logic              clk;
  logic        [1:0] done;
  int unsigned       cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Configurations
  // ===========================================================================

  orm_pp_queue_range_check #(
      .WIDTH(12),
      .DEPTH(96)
  ) u_bcjr (
      .i_clk (clk),
      .o_done(done[0])
  );

  orm_pp_queue_range_check #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_depth5 (
      .i_clk (clk),
      .o_done(done[1])
  );

  // ===========================================================================
  // End and watchdog
  // ===========================================================================

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (&done && !tb_failed) begin
      $display("PASS %s", TEST);
      $finish;
    end
    if (cycle >= WATCHDOG) begin
      tb_fail(TEST, $sformatf("watchdog after %0d clocks, done %b", cycle, done));
    end
  end

endmodule
