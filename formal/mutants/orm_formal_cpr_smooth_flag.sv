// =============================================================================
// orm_formal_cpr_smooth_flag.sv : shift flag of orm_cpr_smooth after reset
// =============================================================================

module orm_formal_cpr_smooth_flag
  import orm_cpr_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_valid,
    input logic              shift_r,
    input logic [WINDOW-1:0] filled_r,
    input logic              res_valid_r
);

  // Flag as the source writes it, beside the copy under proof
  logic written_shift_r;
  logic past_shift_r;
  logic past_written_shift_r;
  logic past_center_r;
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_shift_r <= 1'b0;
    end else begin
      written_shift_r <= i_valid;
    end
    past_shift_r         <= shift_r;
    past_written_shift_r <= written_shift_r;
    past_center_r        <= filled_r[CENTER];
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties from the first reset on
  // ===========================================================================

  // The flag's reset value is overwritten before filled_r lets it be read.
  // A result stage that is read was loaded one clock earlier, under both
  // flags and with the centre of the window filled.
  always_comb begin
    if (reset_seen_r) begin
      if (filled_r[CENTER]) begin
        assert (shift_r == written_shift_r);
      end
      if (res_valid_r) begin
        assert (past_shift_r && past_written_shift_r && past_center_r);
      end
    end
  end

endmodule

bind orm_cpr_smooth orm_formal_cpr_smooth_flag u_flag (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_valid),
    .shift_r    (shift_r),
    .filled_r   (filled_r),
    .res_valid_r(res_valid_r)
);
