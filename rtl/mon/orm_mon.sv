// =============================================================================
// orm_mon.sv : saturating event counters
// =============================================================================

module orm_mon
  import orm_mon_pkg::*;
#(
    parameter int WIDTH = CNT_W
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  orm_mon_event_t                             i_event,
    input  logic                                       i_clear,
    output logic           [NUM_EVENTS-1:0][WIDTH-1:0] o_count
);

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [NUM_EVENTS-1:0][WIDTH-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= '0;
    end else begin
      for (int event_index = 0; event_index < NUM_EVENTS; event_index++) begin
        if (i_event[event_index] && !(&count_r[event_index])) begin
          count_r[event_index] <= count_r[event_index] + 1'b1;
        end
      end
    end
  end

  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_check
    ap_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> count_r[e] >= $past(
        count_r[e]
    ))
    else $error("orm_mon: counter %0d went down without a clear", e);

    ap_counts_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear && i_event[e] && !(&count_r[e]) |=> count_r[e] == $past(
        count_r[e]
    ) + 1'b1)
    else $error("orm_mon: event %0d not counted", e);
  end
`endif

endmodule
