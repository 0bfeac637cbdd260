// =============================================================================
// orm_cpr_rotate.sv : symbol derotation by CORDIC
// =============================================================================

module orm_cpr_rotate
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  orm_tag_t                         i_tag,
    input  orm_sym_vec_t                     i_x,
    input  orm_sym_vec_t                     i_y,
    input  orm_phase_t     [SYM_PER_CLK-1:0] i_phase,
    input  orm_cpr_unit_t                    i_unit,
    output logic                             o_valid,
    output orm_tag_t                         o_tag,
    output orm_sym_vec_t                     o_x,
    output orm_sym_vec_t                     o_y,
    output orm_phase_vec_t                   o_phase,
    output orm_phase_t     [            1:0] o_pilot_phase,
    output orm_cpr_unit_t                    o_unit
);

  localparam int CORDIC_LAT = ROT_STEPS + 3;

  // ===========================================================================
  // Rotators, one a symbol and polarization
  // ===========================================================================

  orm_sym_vec_t [NUM_POL-1:0] symbols;
  orm_sym_vec_t [NUM_POL-1:0] rotated;
  logic [NUM_POL-1:0][SYM_PER_CLK-1:0] rotated_valid;

  assign symbols[POL_X] = i_x;
  assign symbols[POL_Y] = i_y;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    for (genvar lane = 0; lane < SYM_PER_CLK; lane++) begin : g_lane
      orm_phase_t angle;
      orm_phase_t residual;

      assign angle = -i_phase[lane];

      orm_cordic #(
          .ROTATE   (1'b1),
          .IN_W     (SYM_W),
          .OUT_W    (SYM_W),
          .OUT_FRAC (0),
          .PHASE_W  (PHASE_W),
          .STEPS    (ROT_STEPS),
          .GUARD    (ROT_GUARD),
          .GAIN_COMP(1'b1)
      ) u_rotate (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(i_valid),
          .i_x    (symbols[pol][lane].re),
          .i_y    (symbols[pol][lane].im),
          .i_phase(angle),
          .o_valid(rotated_valid[pol][lane]),
          .o_x    (rotated[pol][lane].re),
          .o_y    (rotated[pol][lane].im),
          .o_phase(residual)
      );

      logic unused_residual;
      assign unused_residual = ^residual;
    end
  end

  assign o_x = rotated[POL_X];
  assign o_y = rotated[POL_Y];

  // ===========================================================================
  // Tag and segment results beside the rotators
  // ===========================================================================

  typedef struct packed {
    orm_tag_t       tag;
    orm_phase_vec_t phase;
    orm_cpr_unit_t  unit;
  } side_t;

  side_t                  side_r  [CORDIC_LAT];
  logic  [CORDIC_LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    side_r[0] <= '{tag: i_tag, phase: i_phase, unit: i_unit};
    for (int stage = 1; stage < CORDIC_LAT; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CORDIC_LAT-2:0], i_valid};
    end
  end

  assign o_valid       = valid_r[CORDIC_LAT-1];
  assign o_tag         = side_r[CORDIC_LAT-1].tag;
  assign o_phase       = side_r[CORDIC_LAT-1].phase;
  assign o_pilot_phase = side_r[CORDIC_LAT-1].phase[SYM_PER_CLK-1-:2];
  assign o_unit        = side_r[CORDIC_LAT-1].unit;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rotated_valid == {(NUM_POL * SYM_PER_CLK) {o_valid}})
  else $error("orm_cpr_rotate: rotators and tag out of step");
`endif

endmodule
