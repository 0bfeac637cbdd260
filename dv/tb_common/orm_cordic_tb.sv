// =============================================================================
// orm_cordic_tb.sv : CORDIC bench, four configurations
// =============================================================================

module orm_cordic_tb;
  import orm_tb_common_pkg::*;

  localparam string TEST = "common_cordic";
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

  orm_cordic_check #(
      .NAME     ("vec16"),
      .ROTATE   (1'b0),
      .IN_W     (16),
      .OUT_W    (18),
      .OUT_FRAC (0),
      .PHASE_W  (16),
      .STEPS    (16),
      .GUARD    (4),
      .GAIN_COMP(1'b0),
      .SEED     (11)
  ) u_vec16 (
      .i_clk (clk),
      .o_done(done[0])
  );

  orm_cordic_check #(
      .NAME     ("rot16c"),
      .ROTATE   (1'b1),
      .IN_W     (16),
      .OUT_W    (17),
      .OUT_FRAC (0),
      .PHASE_W  (16),
      .STEPS    (16),
      .GUARD    (4),
      .GAIN_COMP(1'b1),
      .SEED     (12)
  ) u_rot16c (
      .i_clk (clk),
      .o_done(done[1])
  );

  orm_cordic_check #(
      .NAME     ("rot8"),
      .ROTATE   (1'b1),
      .IN_W     (8),
      .OUT_W    (10),
      .OUT_FRAC (2),
      .PHASE_W  (12),
      .STEPS    (10),
      .GUARD    (3),
      .GAIN_COMP(1'b0),
      .SEED     (13)
  ) u_rot8 (
      .i_clk (clk),
      .o_done(done[2])
  );

  orm_cordic_check #(
      .NAME     ("vec8c"),
      .ROTATE   (1'b0),
      .IN_W     (8),
      .OUT_W    (8),
      .OUT_FRAC (0),
      .PHASE_W  (16),
      .STEPS    (12),
      .GUARD    (4),
      .GAIN_COMP(1'b1),
      .SEED     (14)
  ) u_vec8c (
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
