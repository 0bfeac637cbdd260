// =============================================================================
// orm_frm_align.sv : beat delay line and whole-symbol alignment
// =============================================================================

module orm_frm_align
  import orm_pkg::*;
  import orm_frm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_valid,
    input  orm_rx_vec_t                i_x,
    input  orm_rx_vec_t                i_y,
    input  logic                       i_flag,
    input  orm_offset_t                i_offset,
    output orm_rx_vec_t                o_x,
    output orm_rx_vec_t                o_y,
    output logic        [GATE_DEPTH:0] o_flags
);

  // ===========================================================================
  // Delay line, one stage per valid beat
  // ===========================================================================

  orm_rx_vec_t line_x_r   [GATE_DEPTH+1];
  orm_rx_vec_t line_y_r   [GATE_DEPTH+1];
  logic        line_flag_r[GATE_DEPTH+1];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      line_x_r[0]    <= i_x;
      line_y_r[0]    <= i_y;
      line_flag_r[0] <= i_flag;
      for (int k = 1; k <= GATE_DEPTH; k++) begin
        line_x_r[k]    <= line_x_r[k-1];
        line_y_r[k]    <= line_y_r[k-1];
        line_flag_r[k] <= line_flag_r[k-1];
      end
    end
  end

  // ===========================================================================
  // Symbols a and up of the gate beat, then the head of the next beat
  // ===========================================================================

  orm_rx_vec_t head_x;
  orm_rx_vec_t head_y;
  orm_rx_vec_t next_x;
  orm_rx_vec_t next_y;

  assign head_x = line_x_r[GATE_DEPTH];
  assign head_y = line_y_r[GATE_DEPTH];
  assign next_x = line_x_r[GATE_DEPTH-1];
  assign next_y = line_y_r[GATE_DEPTH-1];

  always_comb begin
    o_x = head_x;
    o_y = head_y;
    for (int a = 1; a < SYM_PER_CLK; a++) begin
      if (i_offset == OFFSET_W'(a)) begin
        for (int s = 0; s < SMP_PER_CLK; s++) begin
          if (s < SMP_PER_CLK - 2 * a) begin
            o_x[s] = head_x[s+2*a];
            o_y[s] = head_y[s+2*a];
          end else begin
            o_x[s] = next_x[s+2*a-SMP_PER_CLK];
            o_y[s] = next_y[s+2*a-SMP_PER_CLK];
          end
        end
      end
    end
  end

  for (genvar k = 0; k <= GATE_DEPTH; k++) begin : g_flags
    assign o_flags[k] = line_flag_r[k];
  end

endmodule
