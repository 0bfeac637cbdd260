// =============================================================================
// orm_reset_pipe.sv : registered active-low reset distribution
// =============================================================================

module orm_reset_pipe #(
    parameter int STAGES  = 2,
    parameter int OUTPUTS = 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic [OUTPUTS-1:0] o_rst_n
);

  // ===========================================================================
  // Shared stages
  // ===========================================================================

  logic shared_rst_n;

  if (STAGES > 1) begin : g_shared
    logic [STAGES-2:0] chain_r;

    always_ff @(posedge i_clk) begin
      chain_r[0] <= i_rst_n;
      for (int stage = 1; stage < STAGES - 1; stage++) begin
        chain_r[stage] <= chain_r[stage-1];
      end
    end

    assign shared_rst_n = chain_r[STAGES-2];
  end else begin : g_direct
    assign shared_rst_n = i_rst_n;
  end

  // ===========================================================================
  // Output copies
  // ===========================================================================

  // The copies are equal by design. keep stops synthesis from merging them
  // back into one flop, which would make the reset a single net again.
  (* keep *) logic [OUTPUTS-1:0] copy_r;

  always_ff @(posedge i_clk) begin
    copy_r <= {OUTPUTS{shared_rst_n}};
  end

  assign o_rst_n = copy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 1 && OUTPUTS >= 1)
    else $fatal(1, "orm_reset_pipe: STAGES and OUTPUTS must be 1 or more");
  end

  ap_assert_delay :
  assert property (@(posedge i_clk) !i_rst_n |-> ##STAGES(o_rst_n == '0))
  else $error("orm_reset_pipe: reset assertion not delayed by STAGES");

  ap_release_delay :
  assert property (@(posedge i_clk) i_rst_n |-> ##STAGES(o_rst_n == '1))
  else $error("orm_reset_pipe: reset release not delayed by STAGES");
`endif

endmodule
