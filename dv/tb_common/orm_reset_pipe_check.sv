// =============================================================================
// orm_reset_pipe_check.sv : one reset pipe configuration against a delay line
// =============================================================================

module orm_reset_pipe_check
  import orm_tb_common_pkg::*;
#(
    parameter int          STAGES  = 2,
    parameter int          OUTPUTS = 1,
    parameter int unsigned SEED    = 1,
    parameter int          CLOCKS  = 3000
) (
    input  logic i_clk,
    output logic o_done
);

  localparam string TEST = "common_reset_pipe";

  logic               rst_n;
  logic [OUTPUTS-1:0] rst_n_out;

  orm_reset_pipe #(
      .STAGES (STAGES),
      .OUTPUTS(OUTPUTS)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .o_rst_n(rst_n_out)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  orm_tb_rng rng;

  // Runs of random length, single-clock pulses among them
  initial begin
    int run_left;
    rng      = new(SEED);
    rst_n    = 1'b0;
    run_left = 0;
    forever begin
      if (run_left == 0) begin
        rst_n    = !rst_n;
        run_left = rng.chance(30) ? 1 : 1 + int'(rng.below(3 * STAGES + 8));
      end
      run_left = run_left - 1;
      @(negedge i_clk);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  initial begin
    bit history      [$];
    bit checked_prev;
    int clocks;
    int assertions;
    int releases;
    checked_prev = 1'b0;
    clocks       = 0;
    assertions   = 0;
    releases     = 0;
    o_done       = 1'b0;

    forever begin
      @(posedge i_clk);

      // Every copy shows the input of exactly STAGES clocks before
      if (history.size() == STAGES) begin
        if (rst_n_out !== {OUTPUTS{history[0]}}) begin
          tb_fail(TEST, $sformatf(
                  "%0d stages, outputs %b, input %0d clocks ago was %b",
                  STAGES, rst_n_out, STAGES, history[0]));
        end
        if (clocks > STAGES && history[0] != checked_prev) begin
          if (history[0]) releases = releases + 1;
          else assertions = assertions + 1;
        end
        checked_prev = history[0];
        void'(history.pop_front());
      end
      history.push_back(rst_n);
      clocks = clocks + 1;

      if (clocks >= CLOCKS) begin
        if (assertions < 10 || releases < 10) begin
          tb_fail(TEST, $sformatf("%0d stages not exercised", STAGES));
        end
        o_done = 1'b1;
      end
    end
  end

endmodule
