// =============================================================================
// orm_cordic.sv : pipelined CORDIC, vectoring or rotation
// =============================================================================

module orm_cordic
  import orm_cordic_pkg::*;
#(
    parameter bit ROTATE    = 1'b0,
    parameter int IN_W      = 16,
    parameter int OUT_W     = IN_W + 2,
    parameter int OUT_FRAC  = 0,
    parameter int PHASE_W   = 16,
    parameter int STEPS     = 16,
    parameter int GUARD     = 4,
    parameter bit GAIN_COMP = 1'b0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    input  logic        [PHASE_W-1:0] i_phase,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_x,
    output logic signed [  OUT_W-1:0] o_y,
    output logic        [PHASE_W-1:0] o_phase
);

  localparam int DATA_W = IN_W + 2 + GUARD;
  localparam int Z_GUARD = 4;
  localparam int Z_W = PHASE_W + Z_GUARD;
  localparam int COMP_STAGES = GAIN_COMP ? 1 : 0;
  localparam int LATENCY = STEPS + 2 + COMP_STAGES;

  localparam int KINV_W = KINV_FRAC + 2;
  localparam logic signed [KINV_W-1:0] KINV = KINV_W'(CORDIC_KINV[STEPS]);
  localparam int PROD_W = DATA_W + KINV_W;
  localparam int ROUND_IN_W = GAIN_COMP ? PROD_W : DATA_W;
  localparam int ROUND_SHIFT = GAIN_COMP ? GUARD + KINV_FRAC - OUT_FRAC : GUARD - OUT_FRAC;

  // ===========================================================================
  // Quarter-turn pre-rotation
  // ===========================================================================

  logic signed [DATA_W-1:0] in_x;
  logic signed [DATA_W-1:0] in_y;
  logic signed [DATA_W-1:0] pre_x;
  logic signed [DATA_W-1:0] pre_y;
  logic        [   Z_W-1:0] pre_z;
  logic        [       1:0] quadrant;

  assign in_x = DATA_W'(i_x) <<< GUARD;
  assign in_y = DATA_W'(i_y) <<< GUARD;

  if (ROTATE) begin : g_pre_rotate
    logic [PHASE_W-1:0] residual;

    // Nearest quarter turn, so the residual lies in [-1/8, 1/8) turn
    assign quadrant = 2'((i_phase[PHASE_W-1-:3] + 3'd1) >> 1);
    assign residual = i_phase - {quadrant, (PHASE_W - 2)'(0)};
    assign pre_z    = Z_W'(signed'(residual)) <<< Z_GUARD;

    always_comb begin
      unique case (quadrant)
        2'd0: begin
          pre_x = in_x;
          pre_y = in_y;
        end
        2'd1: begin
          pre_x = -in_y;
          pre_y = in_x;
        end
        2'd2: begin
          pre_x = -in_x;
          pre_y = -in_y;
        end
        default: begin
          pre_x = in_y;
          pre_y = -in_x;
        end
      endcase
    end
  end else begin : g_pre_vector
    always_comb begin
      if (!i_x[IN_W-1]) begin
        pre_x    = in_x;
        pre_y    = in_y;
        quadrant = 2'd0;
      end else if (!i_y[IN_W-1]) begin
        pre_x    = in_y;
        pre_y    = -in_x;
        quadrant = 2'd1;
      end else begin
        pre_x    = -in_y;
        pre_y    = in_x;
        quadrant = 2'd3;
      end
    end

    assign pre_z = (Z_W'(i_phase) << Z_GUARD) + {quadrant, (Z_W - 2)'(0)};
  end

  // ===========================================================================
  // Micro-rotations
  // ===========================================================================

  logic signed [DATA_W-1:0] x_r     [STEPS+1];
  logic signed [DATA_W-1:0] y_r     [STEPS+1];
  logic        [   Z_W-1:0] z_r     [STEPS+1];
  logic        [   STEPS:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_r[0] <= pre_x;
      y_r[0] <= pre_y;
      z_r[0] <= pre_z;
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int ANGLE_SHIFT = ATAN_FRAC - Z_W;
    localparam logic [Z_W-1:0] ANGLE =
        Z_W'((CORDIC_ATAN[step] + (1 << (ANGLE_SHIFT - 1))) >> ANGLE_SHIFT);

    logic clockwise;

    // Rotation drives z to zero, vectoring drives y to zero
    assign clockwise = ROTATE ? z_r[step][Z_W-1] : !y_r[step][DATA_W-1];

    always_ff @(posedge i_clk) begin
      if (valid_r[step]) begin
        if (clockwise) begin
          x_r[step+1] <= x_r[step] + (y_r[step] >>> step);
          y_r[step+1] <= y_r[step] - (x_r[step] >>> step);
          z_r[step+1] <= z_r[step] + ANGLE;
        end else begin
          x_r[step+1] <= x_r[step] - (y_r[step] >>> step);
          y_r[step+1] <= y_r[step] + (x_r[step] >>> step);
          z_r[step+1] <= z_r[step] - ANGLE;
        end
      end
    end
  end

  // ===========================================================================
  // Gain compensation
  // ===========================================================================

  logic signed [ROUND_IN_W-1:0] round_x;
  logic signed [ROUND_IN_W-1:0] round_y;
  logic        [       Z_W-1:0] round_z;
  logic                         round_valid;

  if (GAIN_COMP) begin : g_comp
    logic signed [PROD_W-1:0] prod_x_r;
    logic signed [PROD_W-1:0] prod_y_r;
    logic        [   Z_W-1:0] prod_z_r;
    logic                     prod_valid_r;

    always_ff @(posedge i_clk) begin
      if (valid_r[STEPS]) begin
        prod_x_r <= x_r[STEPS] * KINV;
        prod_y_r <= y_r[STEPS] * KINV;
        prod_z_r <= z_r[STEPS];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        prod_valid_r <= 1'b0;
      end else begin
        prod_valid_r <= valid_r[STEPS];
      end
    end

    assign round_x     = prod_x_r;
    assign round_y     = prod_y_r;
    assign round_z     = prod_z_r;
    assign round_valid = prod_valid_r;
  end else begin : g_no_comp
    assign round_x     = x_r[STEPS];
    assign round_y     = y_r[STEPS];
    assign round_z     = z_r[STEPS];
    assign round_valid = valid_r[STEPS];
  end

  // ===========================================================================
  // Output rounding and saturation
  // ===========================================================================

  localparam logic signed [ROUND_IN_W:0] HALF = (ROUND_SHIFT > 0) ? (1 <<< (ROUND_SHIFT - 1)) : 0;
  localparam logic signed [ROUND_IN_W:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam logic signed [ROUND_IN_W:0] OUT_MIN = -(1 <<< (OUT_W - 1));

  function automatic logic signed [OUT_W-1:0] round_sat(input logic signed [ROUND_IN_W-1:0] value);
    logic signed [ROUND_IN_W:0] rounded;
    rounded = ((ROUND_IN_W + 1)'(value) + HALF) >>> ROUND_SHIFT;
    if (rounded > OUT_MAX) begin
      return OUT_W'(OUT_MAX);
    end else if (rounded < OUT_MIN) begin
      return OUT_W'(OUT_MIN);
    end
    return OUT_W'(rounded);
  endfunction

  localparam logic [Z_W-1:0] HALF_Z = Z_W'(1 << (Z_GUARD - 1));

  always_ff @(posedge i_clk) begin
    if (round_valid) begin
      o_x     <= round_sat(round_x);
      o_y     <= round_sat(round_y);
      o_phase <= PHASE_W'((round_z + HALF_Z) >> Z_GUARD);
    end
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= {valid_r[STEPS-1:0], i_valid};
      o_valid <= round_valid;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (IN_W >= 2 && OUT_W >= 2)
    else $fatal(1, "orm_cordic: IN_W and OUT_W must be 2 or more");
    assert (STEPS >= 1 && STEPS <= CORDIC_STEPS_MAX)
    else $fatal(1, "orm_cordic: STEPS must lie in 1..%0d", CORDIC_STEPS_MAX);
    assert (PHASE_W >= 3 && Z_W < ATAN_FRAC)
    else $fatal(1, "orm_cordic: PHASE_W must lie in 3..%0d", ATAN_FRAC - Z_GUARD - 1);
    assert (OUT_FRAC >= 0 && OUT_FRAC <= GUARD)
    else $fatal(1, "orm_cordic: OUT_FRAC must lie in 0..GUARD");
  end

  ap_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid)
  else $error("orm_cordic: result missing after LATENCY clocks");

  ap_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid)
  else $error("orm_cordic: result without an input");

  ap_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("orm_cordic: unknown valid");

  if (!ROTATE) begin : g_magnitude_check
    ap_magnitude_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_x[OUT_W-1])
    else $error("orm_cordic: negative magnitude");
  end
`endif

endmodule
