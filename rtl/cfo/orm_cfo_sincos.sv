// =============================================================================
// orm_cfo_sincos.sv : sine and cosine of an NCO index
// =============================================================================

module orm_cfo_sincos
  import orm_cfo_pkg::*;
(
    input  logic         i_clk,
    input  orm_nco_idx_t i_idx,
    output orm_trig_t    o_sin,
    output orm_trig_t    o_cos
);

  localparam int REM_W = NCO_IDX_W - 2;

  logic      [      1:0] quadrant;
  logic      [REM_W-1:0] remainder;
  orm_trig_t             rising;
  orm_trig_t             falling;
  orm_trig_t             sin_nxt;
  orm_trig_t             cos_nxt;
  orm_trig_t             sin_r;
  orm_trig_t             cos_r;

  assign quadrant  = i_idx[NCO_IDX_W-1-:2];
  assign remainder = i_idx[REM_W-1:0];
  assign rising    = orm_trig_t'({1'b0, NCO_RISING[remainder]});
  assign falling   = orm_trig_t'({1'b0, NCO_FALLING[remainder]});

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        sin_nxt = rising;
        cos_nxt = falling;
      end
      2'd1: begin
        sin_nxt = falling;
        cos_nxt = -rising;
      end
      2'd2: begin
        sin_nxt = -rising;
        cos_nxt = -falling;
      end
      default: begin
        sin_nxt = -falling;
        cos_nxt = rising;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    sin_r <= sin_nxt;
    cos_r <= cos_nxt;
  end

  assign o_sin = sin_r;
  assign o_cos = cos_r;

endmodule
