// =============================================================================
// orm_cpr_div.sv : weighted mean by pipelined long division
// =============================================================================

module orm_cpr_div
  import orm_cpr_pkg::*;
#(
    parameter int SIDE_W = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [WSUM_W-1:0] i_num,
    input  logic        [BSUM_W-1:0] i_den,
    input  logic        [SIDE_W-1:0] i_side,
    output logic                     o_valid,
    output logic signed [MEAN_W-1:0] o_quot,
    output logic        [SIDE_W-1:0] o_side
);

  localparam int NUM_W  = WSUM_W + 2;
  localparam int DEN_W  = BSUM_W + 1;
  localparam int QUOT_W = MEAN_W;

  // ===========================================================================
  // Operands
  // ===========================================================================

  // floor((2A + B) / 2B) is taken on the magnitude. A negative numerator gets
  // 2B - 1 added to its magnitude first, so it still rounds toward minus infinity.
  logic signed [NUM_W-1:0] numerator;
  logic        [DEN_W-1:0] denominator;

  assign numerator   = (NUM_W'(i_num) <<< 1) + NUM_W'(signed'({1'b0, i_den}));
  assign denominator = {i_den, 1'b0};

  logic [ NUM_W-1:0] rem_r   [QUOT_W+1];
  logic [ DEN_W-1:0] den_r   [QUOT_W+1];
  logic [QUOT_W-1:0] quot_r  [QUOT_W+1];
  logic              neg_r   [QUOT_W+1];
  logic              zero_r  [QUOT_W+1];
  logic [SIDE_W-1:0] side_r  [QUOT_W+1];
  logic [QUOT_W+1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rem_r[0]  <= numerator[NUM_W-1] ?
          NUM_W'(-numerator) + NUM_W'(denominator) - NUM_W'(1) : NUM_W'(numerator);
      den_r[0] <= denominator;
      quot_r[0] <= '0;
      neg_r[0] <= numerator[NUM_W-1];
      zero_r[0] <= (i_den == '0);
      side_r[0] <= i_side;
    end
  end

  // ===========================================================================
  // Quotient bits, most significant first
  // ===========================================================================

  for (genvar stage = 0; stage < QUOT_W; stage++) begin : g_stage
    localparam int BIT = QUOT_W - 1 - stage;

    logic [NUM_W-1:0] trial;
    logic             fits;

    assign trial = NUM_W'(den_r[stage]) << BIT;
    assign fits  = rem_r[stage] >= trial;

    always_ff @(posedge i_clk) begin
      if (valid_r[stage]) begin
        rem_r[stage+1]  <= fits ? rem_r[stage] - trial : rem_r[stage];
        den_r[stage+1]  <= den_r[stage];
        quot_r[stage+1] <= quot_r[stage] | (fits ? QUOT_W'(1) << BIT : '0);
        neg_r[stage+1]  <= neg_r[stage];
        zero_r[stage+1] <= zero_r[stage];
        side_r[stage+1] <= side_r[stage];
      end
    end
  end

  // ===========================================================================
  // Sign
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (valid_r[QUOT_W]) begin
      if (zero_r[QUOT_W]) begin
        o_quot <= '0;
      end else begin
        o_quot <= neg_r[QUOT_W] ? -signed'(quot_r[QUOT_W]) : signed'(quot_r[QUOT_W]);
      end
      o_side <= side_r[QUOT_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[QUOT_W:0], i_valid};
    end
  end

  assign o_valid = valid_r[QUOT_W+1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the quotient fits its bits, so the last remainder is below the divisor
  ap_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[QUOT_W] && !zero_r[QUOT_W] |-> rem_r[QUOT_W] < NUM_W'(den_r[QUOT_W]))
  else $error("orm_cpr_div: quotient overflow");
`endif

endmodule
