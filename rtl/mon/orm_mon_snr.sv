// =============================================================================
// orm_mon_snr.sv : SNR in dB from error and known energy
// =============================================================================

module orm_mon_snr
  import orm_mon_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  orm_mon_nrg_sum_t i_err_energy,
    input  orm_mon_nrg_sum_t i_ref_energy,
    output logic             o_valid,
    output orm_mon_snr_t     o_snr,
    output logic             o_snr_valid
);

  // ===========================================================================
  // Logarithms and difference
  // ===========================================================================

  logic                     diff_valid_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic                     no_ref_r;
  logic                     no_err_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      diff_r <= signed'(DIFF_W'(orm_mon_log2(
          i_ref_energy
      ))) - signed'(DIFF_W'(orm_mon_log2(
          i_err_energy
      )));
      no_ref_r <= i_ref_energy == '0;
      no_err_r <= i_err_energy == '0;
    end
  end

  // ===========================================================================
  // Scale to dB, round half up
  // ===========================================================================

  localparam int PROD_W = DIFF_W + DB_SCALE_W + 1;

  logic signed [PROD_W-1:0] product;
  logic signed [PROD_W-1:0] rounded;

  assign product = PROD_W'(diff_r) * signed'(PROD_W'(DB_SCALE));
  assign rounded = (product + PROD_W'(1 << (DB_SHIFT - 1))) >>> DB_SHIFT;

  always_ff @(posedge i_clk) begin
    if (diff_valid_r) begin
      if (no_ref_r) begin
        o_snr       <= '0;
        o_snr_valid <= 1'b0;
      end else if (no_err_r) begin
        o_snr       <= SNR_MAX;
        o_snr_valid <= 1'b1;
      end else begin
        o_snr       <= SNR_W'(rounded);
        o_snr_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
      o_valid      <= 1'b0;
    end else begin
      diff_valid_r <= i_valid;
      o_valid      <= diff_valid_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // |D| is at most 40 octaves, so the SNR never reaches the format's edge
  ap_snr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    diff_valid_r |-> rounded < PROD_W'(SNR_MAX) && rounded > -PROD_W'(SNR_MAX))
  else $error("orm_mon_snr: SNR outside its format");
`endif

endmodule
