// =============================================================================
// orm_reset_pipe_tb.sv : reset pipe bench, three configurations
// =============================================================================

module orm_reset_pipe_tb;
  import orm_tb_common_pkg::*;

  localparam string TEST = "common_reset_pipe";
  localparam int unsigned WATCHDOG = 20_000;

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

  orm_reset_pipe_check #(
      .STAGES (1),
      .OUTPUTS(2),
      .SEED   (71)
  ) u_stages1 (
      .i_clk (clk),
      .o_done(done[0])
  );

  orm_reset_pipe_check #(
      .STAGES (2),
      .OUTPUTS(1),
      .SEED   (72)
  ) u_stages2 (
      .i_clk (clk),
      .o_done(done[1])
  );

  orm_reset_pipe_check #(
      .STAGES (4),
      .OUTPUTS(12),
      .SEED   (73)
  ) u_stages4 (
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
