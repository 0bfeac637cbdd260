// =============================================================================
// orm_twin_cover.sv : counts the clocks on which an assertion is reached
// =============================================================================

module orm_twin_cover
  import orm_twin_pkg::*;
#(
    parameter orm_twin_e TWIN = TWIN_ENGINE_FREE
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_reached
);

  longint unsigned count;

  initial begin
    count = 0;
    twin_instances++;
  end

  // A plain process counts, because the action of a cover property runs only
  // with coverage on in the Verilator model.
  always @(posedge i_clk) begin
    if (i_rst_n && i_reached) begin
      count <= count + 1;
    end
  end

  // The test names the assertions it must reach in +twins=<hex mask>. Every
  // instance adds its count, and the last one reports all of them, so an
  // assertion whose module is missing from the test is reported too.
  final begin
    logic [NUM_TWINS-1:0] required;
    int                   missed;
    twin_hits[TWIN] += count;
    twin_instances--;
    if (twin_instances == 0 && $value$plusargs("twins=%h", required)) begin
      missed = 0;
      for (int twin = 0; twin < NUM_TWINS; twin++) begin
        if (required[twin]) begin
          $display("twin %s reached on %0d clocks", TWIN_NAME[twin], twin_hits[twin]);
          missed += int'(twin_hits[twin] == 0);
        end
      end
      if (missed != 0) begin
        $error("twin: %0d proved assertions never reached", missed);
      end
    end
  end

endmodule
