// =============================================================================
// orm_cpr_raw.sv : raw boundary phase by vectoring
// =============================================================================

module orm_cpr_raw
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  orm_cpr_set_t [         1:0] i_set,
    input  logic                        i_valid,
    input  logic signed  [  CORR_W-1:0] i_cr,
    input  logic signed  [  CORR_W-1:0] i_ci,
    input  logic         [ENERGY_W-1:0] i_energy,
    input  orm_cpr_bnd_t                i_bnd,
    output logic                        o_valid,
    output orm_phase_t                  o_phase,
    output logic                        o_present,
    output orm_cpr_bnd_t                o_bnd
);

  localparam int SHIFT_W    = $clog2(CORR_W);
  localparam int CORDIC_LAT = VEC_STEPS + 2;
  localparam int SIDE_W     = 1 + $bits(orm_cpr_bnd_t);

  // ===========================================================================
  // Energy test and shift
  // ===========================================================================

  logic [ENERGY_W-1:0] energy_thr;
  logic                present;
  int                  length;

  assign energy_thr = ENERGY_W'(i_set[i_bnd.bank].energy_thr) << ENERGY_THR_SHIFT;
  assign present    = (i_energy != '0) && (i_energy >= energy_thr);

  always_comb begin
    int length_r;
    int length_i;
    length_r = orm_cpr_bit_len(i_cr);
    length_i = orm_cpr_bit_len(i_ci);
    length   = (length_r > length_i) ? length_r : length_i;
  end

  logic                      norm_valid_r;
  logic signed [ CORR_W-1:0] norm_cr_r;
  logic signed [ CORR_W-1:0] norm_ci_r;
  logic        [SHIFT_W-1:0] norm_shift_r;
  logic        [ SIDE_W-1:0] norm_side_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      norm_cr_r    <= i_cr;
      norm_ci_r    <= i_ci;
      norm_shift_r <= (length > VEC_W - 1) ? SHIFT_W'(length - (VEC_W - 1)) : '0;
      norm_side_r  <= {present, i_bnd};
    end
  end

  logic                     vec_valid_r;
  logic signed [ VEC_W-1:0] vec_x_r;
  logic signed [ VEC_W-1:0] vec_y_r;
  logic        [SIDE_W-1:0] vec_side_r;

  always_ff @(posedge i_clk) begin
    if (norm_valid_r) begin
      vec_x_r    <= VEC_W'(norm_cr_r >>> norm_shift_r);
      vec_y_r    <= VEC_W'(norm_ci_r >>> norm_shift_r);
      vec_side_r <= norm_side_r;
    end
  end

  // ===========================================================================
  // Vectoring
  // ===========================================================================

  logic cordic_valid;
  logic signed [VEC_W+1:0] cordic_magnitude;
  logic signed [VEC_W+1:0] cordic_residual;

  orm_cordic #(
      .ROTATE   (1'b0),
      .IN_W     (VEC_W),
      .OUT_W    (VEC_W + 2),
      .OUT_FRAC (0),
      .PHASE_W  (PHASE_W),
      .STEPS    (VEC_STEPS),
      .GAIN_COMP(1'b0)
  ) u_vector (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vec_valid_r),
      .i_x    (vec_x_r),
      .i_y    (vec_y_r),
      .i_phase('0),
      .o_valid(cordic_valid),
      .o_x    (cordic_magnitude),
      .o_y    (cordic_residual),
      .o_phase(o_phase)
  );

  logic unused_cordic;
  assign unused_cordic = ^{cordic_magnitude, cordic_residual};

  // side data beside the CORDIC
  logic [SIDE_W-1:0] side_r[CORDIC_LAT];

  always_ff @(posedge i_clk) begin
    side_r[0] <= vec_side_r;
    for (int stage = 1; stage < CORDIC_LAT; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  assign o_valid = cordic_valid;
  assign {o_present, o_bnd} = side_r[CORDIC_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
      vec_valid_r  <= 1'b0;
    end else begin
      norm_valid_r <= i_valid;
      vec_valid_r  <= norm_valid_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam logic signed [CORR_W-1:0] VEC_MAX = (CORR_W'(1) <<< (VEC_W - 1)) - 1;
  localparam logic signed [CORR_W-1:0] VEC_MIN = -(CORR_W'(1) <<< (VEC_W - 1));

  ap_vector_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    norm_valid_r |->
        (norm_cr_r >>> norm_shift_r) <= VEC_MAX && (norm_cr_r >>> norm_shift_r) >= VEC_MIN &&
        (norm_ci_r >>> norm_shift_r) <= VEC_MAX && (norm_ci_r >>> norm_shift_r) >= VEC_MIN)
  else $error("orm_cpr_raw: vectoring input out of range");
`endif

endmodule
