// =============================================================================
// orm_recip.sv : reciprocal by seed table and Newton steps
// =============================================================================

module orm_recip #(
    parameter  int IN_W       = 32,
    parameter  int MANT_W     = 16,
    parameter  int TABLE_BITS = 8,
    parameter  int STEPS      = 1,
    localparam int EXP_W      = $clog2(IN_W)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [  IN_W-1:0] i_value,
    output logic              o_valid,
    output logic [MANT_W-1:0] o_mant,
    output logic [ EXP_W-1:0] o_exp,
    output logic              o_zero
);

  localparam int FRAC = MANT_W - 1;
  localparam int WORK_FRAC = MANT_W + 2;
  localparam int WORK_W = WORK_FRAC + 1;
  localparam int SEED_FRAC = TABLE_BITS + 3;
  localparam int TABLE_SIZE = 1 << TABLE_BITS;
  localparam int LATENCY = 2 + 3 * STEPS;
  localparam logic [MANT_W-1:0] MANT_MAX = '1;

  // Seed k is 1 / (midpoint of interval k), rounded. The divide runs at
  // elaboration only.
  function automatic int seed_value(input int k);
    int numerator;
    int denominator;
    numerator   = 1 << (2 * TABLE_BITS + 4);
    denominator = (1 << (TABLE_BITS + 1)) + 2 * k + 1;
    return (2 * numerator + denominator) / (2 * denominator);
  endfunction

  // valid_r[k] qualifies the registers of stage k + 1
  logic [LATENCY-1:0] valid_r;

  // ===========================================================================
  // Normalization
  // ===========================================================================

  localparam int NORM_W = (IN_W > WORK_W) ? IN_W : WORK_W;

  logic [ EXP_W-1:0] msb_index;
  logic [WORK_W-1:0] work_mant;

  always_comb begin
    msb_index = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (i_value[bit_index]) begin
        msb_index = EXP_W'(bit_index);
      end
    end
  end

  // Leading one to the top, then the top WORK_W bits
  assign work_mant = WORK_W'((NORM_W'(i_value) << (NORM_W - 1 - int'(msb_index))) >>
                             (NORM_W - WORK_W));

  logic [WORK_W-1:0] norm_mant_r;
  logic [ EXP_W-1:0] norm_exp_r;
  logic              norm_zero_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      norm_mant_r <= work_mant;
      norm_exp_r  <= msb_index;
      norm_zero_r <= (i_value == '0);
    end
  end

  // ===========================================================================
  // Seed lookup
  // ===========================================================================

  logic [SEED_FRAC-1:0] seed_rom[TABLE_SIZE];

  for (genvar k = 0; k < TABLE_SIZE; k++) begin : g_seed
    assign seed_rom[k] = SEED_FRAC'(seed_value(k));
  end

  // Estimate, mantissa, exponent and zero flag entering each Newton step
  logic [WORK_W-1:0] est_r  [STEPS];
  logic [WORK_W-1:0] mant_r [STEPS];
  logic [ EXP_W-1:0] exp_r  [STEPS];
  logic [ STEPS-1:0] zero_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      est_r[0]  <= WORK_W'(seed_rom[norm_mant_r[WORK_FRAC-1-:TABLE_BITS]]);
      mant_r[0] <= norm_mant_r;
      exp_r[0]  <= norm_exp_r;
      zero_r[0] <= norm_zero_r;
    end
  end

  // ===========================================================================
  // Newton steps
  // ===========================================================================

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int EST_FRAC = (step == 0) ? SEED_FRAC : WORK_FRAC;
    localparam int EST_W = EST_FRAC + 1;
    localparam int PROD_W = WORK_W + EST_W;
    localparam int STAGE = 3 * step + 1;
    localparam bit LAST = (step == STEPS - 1);
    localparam int ROUND_SHIFT = LAST ? EST_FRAC + WORK_FRAC - FRAC : EST_FRAC;
    localparam logic [PROD_W:0] HALF = (PROD_W + 1)'(1) << (ROUND_SHIFT - 1);

    logic [ EST_W-1:0] est;
    logic [WORK_W-1:0] correction_r;
    logic [ EST_W-1:0] est_a_r;
    logic [ EXP_W-1:0] exp_a_r;
    logic              zero_a_r;
    logic [PROD_W-1:0] refined_r;
    logic [ EXP_W-1:0] exp_b_r;
    logic              zero_b_r;

    assign est = EST_W'(est_r[step]);

    // 2 - m*r, as the complement of the top bits of m*r
    always_ff @(posedge i_clk) begin
      if (valid_r[STAGE]) begin
        correction_r <= ~WORK_W'((PROD_W'(mant_r[step]) * PROD_W'(est)) >> EST_FRAC);
        est_a_r      <= est;
        exp_a_r      <= exp_r[step];
        zero_a_r     <= zero_r[step];
      end
    end

    // r * (2 - m*r)
    always_ff @(posedge i_clk) begin
      if (valid_r[STAGE+1]) begin
        refined_r <= PROD_W'(est_a_r) * PROD_W'(correction_r);
        exp_b_r   <= exp_a_r;
        zero_b_r  <= zero_a_r;
      end
    end

    if (LAST) begin : g_output
      logic [PROD_W:0] rounded;
      assign rounded = ((PROD_W + 1)'(refined_r) + HALF) >> ROUND_SHIFT;

      always_ff @(posedge i_clk) begin
        if (valid_r[STAGE+2]) begin
          if (zero_b_r) begin
            o_mant <= '0;
            o_exp  <= '0;
          end else begin
            o_mant <= (rounded > (PROD_W + 1)'(MANT_MAX)) ? MANT_MAX : MANT_W'(rounded);
            o_exp  <= exp_b_r;
          end
          o_zero <= zero_b_r;
        end
      end
    end else begin : g_next
      logic [WORK_W-1:0] mant_a_r;
      logic [WORK_W-1:0] mant_b_r;

      always_ff @(posedge i_clk) begin
        if (valid_r[STAGE]) begin
          mant_a_r <= mant_r[step];
        end
        if (valid_r[STAGE+1]) begin
          mant_b_r <= mant_a_r;
        end
        if (valid_r[STAGE+2]) begin
          est_r[step+1]  <= WORK_W'(((PROD_W + 1)'(refined_r) + HALF) >> ROUND_SHIFT);
          mant_r[step+1] <= mant_b_r;
          exp_r[step+1]  <= exp_b_r;
          zero_r[step+1] <= zero_b_r;
        end
      end
    end
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (IN_W >= 2 && MANT_W >= 2 && STEPS >= 1)
    else $fatal(1, "orm_recip: IN_W and MANT_W must be 2 or more, STEPS 1 or more");
    assert (TABLE_BITS >= 1 && TABLE_BITS <= MANT_W - 1 && TABLE_BITS <= 12)
    else $fatal(1, "orm_recip: TABLE_BITS must lie in 1..min(MANT_W - 1, 12)");
  end

  ap_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid)
  else $error("orm_recip: result missing after LATENCY clocks");

  ap_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid)
  else $error("orm_recip: result without an input");

  ap_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("orm_recip: unknown valid");

  ap_mant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_zero |-> o_mant >= MANT_W'(1 << (FRAC - 1)) && o_mant <= MANT_W'(1 << FRAC))
  else $error("orm_recip: mantissa outside [0.5, 1]");
`endif

endmodule
