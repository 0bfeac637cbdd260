// =============================================================================
// orm_tgt_solve.sv : sequential solver of the target normal equations
// =============================================================================

module orm_tgt_solve
  import orm_pkg::*;
  import orm_tgt_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  orm_fit_t     i_fit,
    output logic         o_busy,
    output logic         o_done,
    output logic         o_solved,
    output orm_fit_set_t o_set
);

  localparam int STEP_W     = 7;
  localparam int CHECK_STEP = 80;
  localparam int RECIP_STEP = 24;
  localparam int DIM_W      = $clog2(NUM_DIM);
  localparam int DET_EXP_W  = $clog2(DET_W);
  localparam int CNT_EXP_W  = $clog2(COUNT_W + 1);
  localparam int MANT_W     = 16;
  localparam int TAP_MAX    = (1 << (TGT_W - 1)) - 1;
  localparam int NVAR_MAX   = (1 << NVAR_W) - 1;

  // shifts of the high part of a split operand, alone and times four
  localparam logic [SHIFT_W-1:0] SHIFT_HIGH  = SHIFT_W'(SPLIT);
  localparam logic [SHIFT_W-1:0] SHIFT_HIGH4 = SHIFT_W'(SPLIT + 2);

  // ===========================================================================
  // Program of one dimension
  // ===========================================================================

  function automatic orm_tgt_op_t mac(input orm_tgt_opd_e opa, input orm_tgt_opd_e opb,
                                      input logic neg, input logic [SHIFT_W-1:0] shift,
                                      input logic first, input logic last, input orm_tgt_reg_e dest,
                                      input orm_tgt_post_e post);
    orm_tgt_op_t op;
    op.valid = 1'b1;
    op.first = first;
    op.last  = last;
    op.neg   = neg;
    op.shift = shift;
    op.opa   = opa;
    op.opb   = opb;
    op.dest  = dest;
    op.post  = post;
    return op;
  endfunction

  // A value written back is read five steps after its last product.
  function automatic orm_tgt_op_t program_op(input logic [STEP_W-1:0] step);
    orm_tgt_op_t op;
    op = '0;
    case (step)
      // adjugate
      7'd0:  op = mac(OPD_N, OPD_N, 1'b0, SHIFT_W'(0), 1'b1, 1'b1, REG_NN, POST_PLAIN);
      7'd1:  op = mac(OPD_N, OPD_N, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_M00, POST_PLAIN);
      7'd2:  op = mac(OPD_C, OPD_C, 1'b1, SHIFT_W'(0), 1'b0, 1'b1, REG_M00, POST_PLAIN);
      7'd3:  op = mac(OPD_N, OPD_N, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_M11, POST_PLAIN);
      7'd4:  op = mac(OPD_B, OPD_B, 1'b1, SHIFT_W'(0), 1'b0, 1'b1, REG_M11, POST_PLAIN);
      7'd5:  op = mac(OPD_N, OPD_N, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_M22, POST_PLAIN);
      7'd6:  op = mac(OPD_A, OPD_A, 1'b1, SHIFT_W'(0), 1'b0, 1'b1, REG_M22, POST_PLAIN);
      7'd7:  op = mac(OPD_B, OPD_C, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_M01, POST_PLAIN);
      7'd8:  op = mac(OPD_A, OPD_N, 1'b1, SHIFT_W'(0), 1'b0, 1'b1, REG_M01, POST_PLAIN);
      7'd9:  op = mac(OPD_A, OPD_C, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_M02, POST_PLAIN);
      7'd10: op = mac(OPD_B, OPD_N, 1'b1, SHIFT_W'(0), 1'b0, 1'b1, REG_M02, POST_PLAIN);
      7'd11: op = mac(OPD_A, OPD_B, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_M12, POST_PLAIN);
      7'd12: op = mac(OPD_C, OPD_N, 1'b1, SHIFT_W'(0), 1'b0, 1'b1, REG_M12, POST_PLAIN);

      // determinant and pivot product
      7'd17: op = mac(OPD_M00, OPD_N, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_D3, POST_PLAIN);
      7'd18: op = mac(OPD_M01, OPD_A, 1'b0, SHIFT_W'(0), 1'b0, 1'b0, REG_D3, POST_PLAIN);
      7'd19: op = mac(OPD_M02, OPD_B, 1'b0, SHIFT_W'(0), 1'b0, 1'b1, REG_D3, POST_PLAIN);
      7'd20: op = mac(OPD_M22, OPD_N, 1'b0, SHIFT_W'(0), 1'b1, 1'b1, REG_ND2, POST_PLAIN);

      // numerators
      7'd21: op = mac(OPD_B0, OPD_M00, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_K0, POST_PLAIN);
      7'd22: op = mac(OPD_B1, OPD_M01, 1'b0, SHIFT_W'(0), 1'b0, 1'b0, REG_K0, POST_PLAIN);
      7'd23: op = mac(OPD_B2, OPD_M02, 1'b0, SHIFT_W'(0), 1'b0, 1'b1, REG_K0, POST_PLAIN);
      7'd24: op = mac(OPD_B0, OPD_M01, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_K1, POST_PLAIN);
      7'd25: op = mac(OPD_B1, OPD_M11, 1'b0, SHIFT_W'(0), 1'b0, 1'b0, REG_K1, POST_PLAIN);
      7'd26: op = mac(OPD_B2, OPD_M12, 1'b0, SHIFT_W'(0), 1'b0, 1'b1, REG_K1, POST_PLAIN);
      7'd27: op = mac(OPD_B0, OPD_M02, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_K2, POST_PLAIN);
      7'd28: op = mac(OPD_B1, OPD_M12, 1'b0, SHIFT_W'(0), 1'b0, 1'b0, REG_K2, POST_PLAIN);
      7'd29: op = mac(OPD_B2, OPD_M22, 1'b0, SHIFT_W'(0), 1'b0, 1'b1, REG_K2, POST_PLAIN);

      // taps
      7'd34: op = mac(OPD_K0_LO, OPD_W, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_H0, POST_TAP);
      7'd35: op = mac(OPD_K0_HI, OPD_W, 1'b0, SHIFT_HIGH, 1'b0, 1'b1, REG_H0, POST_TAP);
      7'd36: op = mac(OPD_K1_LO, OPD_W, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_H1, POST_TAP);
      7'd37: op = mac(OPD_K1_HI, OPD_W, 1'b0, SHIFT_HIGH, 1'b0, 1'b1, REG_H1, POST_TAP);
      7'd38: op = mac(OPD_K2_LO, OPD_W, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_H2, POST_TAP);
      7'd39: op = mac(OPD_K2_HI, OPD_W, 1'b0, SHIFT_HIGH, 1'b0, 1'b1, REG_H2, POST_TAP);

      // target energy and tap products
      7'd44: op = mac(OPD_H0, OPD_H0, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_E, POST_PLAIN);
      7'd45: op = mac(OPD_H1, OPD_H1, 1'b0, SHIFT_W'(0), 1'b0, 1'b0, REG_E, POST_PLAIN);
      7'd46: op = mac(OPD_H2, OPD_H2, 1'b0, SHIFT_W'(0), 1'b0, 1'b1, REG_E, POST_PLAIN);
      7'd47: op = mac(OPD_H0, OPD_H1, 1'b0, SHIFT_W'(0), 1'b1, 1'b1, REG_HH01, POST_PLAIN);
      7'd48: op = mac(OPD_H0, OPD_H2, 1'b0, SHIFT_W'(0), 1'b1, 1'b1, REG_HH02, POST_PLAIN);
      7'd49: op = mac(OPD_H1, OPD_H2, 1'b0, SHIFT_W'(0), 1'b1, 1'b1, REG_HH12, POST_PLAIN);

      // residual: 4 Q - 12 h.B + 9 (n E + 2 (a h0 h1 + b h0 h2 + c h1 h2))
      7'd54: op = mac(OPD_Q_LO, OPD_ONE, 1'b0, SHIFT_W'(2), 1'b1, 1'b0, REG_RES, POST_PLAIN);
      7'd55: op = mac(OPD_Q_HI, OPD_ONE, 1'b0, SHIFT_HIGH4, 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd56: op = mac(OPD_B0, OPD_H0, 1'b1, SHIFT_W'(3), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd57: op = mac(OPD_B0, OPD_H0, 1'b1, SHIFT_W'(2), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd58: op = mac(OPD_B1, OPD_H1, 1'b1, SHIFT_W'(3), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd59: op = mac(OPD_B1, OPD_H1, 1'b1, SHIFT_W'(2), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd60: op = mac(OPD_B2, OPD_H2, 1'b1, SHIFT_W'(3), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd61: op = mac(OPD_B2, OPD_H2, 1'b1, SHIFT_W'(2), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd62: op = mac(OPD_E, OPD_N, 1'b0, SHIFT_W'(3), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd63: op = mac(OPD_E, OPD_N, 1'b0, SHIFT_W'(0), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd64: op = mac(OPD_HH01, OPD_A, 1'b0, SHIFT_W'(4), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd65: op = mac(OPD_HH01, OPD_A, 1'b0, SHIFT_W'(1), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd66: op = mac(OPD_HH02, OPD_B, 1'b0, SHIFT_W'(4), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd67: op = mac(OPD_HH02, OPD_B, 1'b0, SHIFT_W'(1), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd68: op = mac(OPD_HH12, OPD_C, 1'b0, SHIFT_W'(4), 1'b0, 1'b0, REG_RES, POST_PLAIN);
      7'd69: op = mac(OPD_HH12, OPD_C, 1'b0, SHIFT_W'(1), 1'b0, 1'b1, REG_RES, POST_PLAIN);

      // noise variance
      7'd74:   op = mac(OPD_RES_LO, OPD_V, 1'b0, SHIFT_W'(0), 1'b1, 1'b0, REG_NVAR, POST_NVAR);
      7'd75:   op = mac(OPD_RES_HI, OPD_V, 1'b0, SHIFT_HIGH, 1'b0, 1'b1, REG_NVAR, POST_NVAR);
      default: op = '0;
    endcase
    return op;
  endfunction

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  typedef enum logic [1:0] {
    SOLVE_IDLE,
    SOLVE_RUN,
    SOLVE_DONE
  } solve_state_e;

  solve_state_e              state_r;
  logic         [STEP_W-1:0] step_r;
  logic         [ DIM_W-1:0] dim_r;
  logic                      fail_r;
  orm_fit_t                  fit_r;
  logic                      check;

  assign check = state_r == SOLVE_RUN && step_r == STEP_W'(CHECK_STEP);

  logic dim_fail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SOLVE_IDLE;
      step_r  <= '0;
      dim_r   <= '0;
      fail_r  <= 1'b0;
    end else begin
      case (state_r)
        SOLVE_IDLE: begin
          if (i_start) begin
            state_r <= SOLVE_RUN;
            step_r  <= '0;
            dim_r   <= '0;
            fail_r  <= !i_fit.matched || i_fit.blanked || i_fit.count < COUNT_W'(LS_MIN_POS);
          end
        end
        SOLVE_RUN: begin
          if (check) begin
            fail_r <= fail_r || dim_fail;
            step_r <= '0;
            dim_r  <= dim_r + 1'b1;
            if (dim_r == DIM_W'(NUM_DIM - 1)) begin
              state_r <= SOLVE_DONE;
            end
          end else begin
            step_r <= step_r + 1'b1;
          end
        end
        default: begin
          state_r <= SOLVE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SOLVE_IDLE && i_start) begin
      fit_r <= i_fit;
    end
  end

  assign o_busy   = state_r != SOLVE_IDLE;
  assign o_done   = state_r == SOLVE_DONE;
  assign o_solved = !fail_r;

  // ===========================================================================
  // Reciprocals of the count and of 3 D3
  // ===========================================================================

  logic signed [    REG_W-1:0] regs              [NUM_REGS];

  logic                        count_recip_valid;
  logic        [   MANT_W-1:0] count_recip_mant;
  logic        [CNT_EXP_W-1:0] count_recip_exp;
  logic                        count_recip_zero;
  logic                        det_recip_start;
  logic        [    DET_W-1:0] det_value;
  logic                        det_recip_valid;
  logic        [   MANT_W-1:0] det_recip_mant;
  logic        [DET_EXP_W-1:0] det_recip_exp;
  logic                        det_recip_zero;

  // a zero count or determinant fails by the count and pivot tests
  logic                        unused_recip;
  assign unused_recip = ^{count_recip_zero, det_recip_zero, fit_r.epoch, fit_r.three_tap,
                         fit_r.matched, fit_r.blanked};

  orm_recip #(
      .IN_W      (COUNT_W + 1),
      .MANT_W    (MANT_W),
      .TABLE_BITS(8),
      .STEPS     (1)
  ) u_count_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(state_r == SOLVE_IDLE && i_start),
      .i_value((COUNT_W + 1)'(i_fit.count)),
      .o_valid(count_recip_valid),
      .o_mant (count_recip_mant),
      .o_exp  (count_recip_exp),
      .o_zero (count_recip_zero)
  );

  assign det_recip_start = state_r == SOLVE_RUN && step_r == STEP_W'(RECIP_STEP);
  assign det_value = DET_W'(regs[REG_D3] + (regs[REG_D3] <<< 1));

  orm_recip #(
      .IN_W      (DET_W),
      .MANT_W    (MANT_W),
      .TABLE_BITS(8),
      .STEPS     (1)
  ) u_det_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(det_recip_start),
      .i_value(det_value),
      .o_valid(det_recip_valid),
      .o_mant (det_recip_mant),
      .o_exp  (det_recip_exp),
      .o_zero (det_recip_zero)
  );

  logic [   MANT_W-1:0] count_mant_r;
  logic [CNT_EXP_W-1:0] count_exp_r;
  logic [   MANT_W-1:0] det_mant_r;
  logic [DET_EXP_W-1:0] det_exp_r;

  always_ff @(posedge i_clk) begin
    if (count_recip_valid) begin
      count_mant_r <= count_recip_mant;
      count_exp_r  <= count_recip_exp;
    end
    if (det_recip_valid) begin
      det_mant_r <= det_recip_mant;
      det_exp_r  <= det_recip_exp;
    end
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  orm_fit_dim_t fit_dim;
  assign fit_dim = fit_r.dim[dim_r];

  function automatic logic signed [REG_W-1:0] low_part(input logic [SPLIT-1:0] value);
    return REG_W'({1'b0, value});
  endfunction

  function automatic logic signed [REG_W-1:0] high_part(input logic signed [REG_W-1:0] value);
    return value >>> SPLIT;
  endfunction

  function automatic logic signed [REG_W-1:0] operand(input orm_tgt_opd_e opd);
    logic signed [REG_W-1:0] value;
    case (opd)
      OPD_ONE:    value = REG_W'(1);
      OPD_N:      value = REG_W'({1'b0, fit_r.count});
      OPD_A:      value = REG_W'(fit_dim.g01);
      OPD_B:      value = REG_W'(fit_dim.g02);
      OPD_C:      value = REG_W'(fit_dim.g12);
      OPD_B0:     value = REG_W'($signed(fit_dim.b[0]));
      OPD_B1:     value = REG_W'($signed(fit_dim.b[1]));
      OPD_B2:     value = REG_W'($signed(fit_dim.b[2]));
      OPD_Q_LO:   value = low_part(fit_dim.q[SPLIT-1:0]);
      OPD_Q_HI:   value = high_part(REG_W'({1'b0, fit_dim.q}));
      OPD_W:      value = REG_W'({1'b0, det_mant_r});
      OPD_V:      value = REG_W'({1'b0, count_mant_r});
      OPD_M00:    value = regs[REG_M00];
      OPD_M11:    value = regs[REG_M11];
      OPD_M22:    value = regs[REG_M22];
      OPD_M01:    value = regs[REG_M01];
      OPD_M02:    value = regs[REG_M02];
      OPD_M12:    value = regs[REG_M12];
      OPD_K0_LO:  value = low_part(regs[REG_K0][SPLIT-1:0]);
      OPD_K0_HI:  value = high_part(regs[REG_K0]);
      OPD_K1_LO:  value = low_part(regs[REG_K1][SPLIT-1:0]);
      OPD_K1_HI:  value = high_part(regs[REG_K1]);
      OPD_K2_LO:  value = low_part(regs[REG_K2][SPLIT-1:0]);
      OPD_K2_HI:  value = high_part(regs[REG_K2]);
      OPD_H0:     value = regs[REG_H0];
      OPD_H1:     value = regs[REG_H1];
      OPD_H2:     value = regs[REG_H2];
      OPD_E:      value = regs[REG_E];
      OPD_HH01:   value = regs[REG_HH01];
      OPD_HH02:   value = regs[REG_HH02];
      OPD_HH12:   value = regs[REG_HH12];
      OPD_RES_LO: value = low_part(regs[REG_RES][SPLIT-1:0]);
      OPD_RES_HI: value = high_part(regs[REG_RES]);
      default:    value = '0;
    endcase
    return value;
  endfunction

  // ===========================================================================
  // Multiply and accumulate
  // ===========================================================================

  orm_tgt_op_t             op;
  logic signed [REG_W-1:0] opa_full;
  logic signed [REG_W-1:0] opb_full;

  always_comb begin
    op       = (state_r == SOLVE_RUN) ? program_op(step_r) : '0;
    opa_full = operand(op.opa);
    opb_full = operand(op.opb);
  end

  orm_tgt_op_t              mul_op_r;
  logic signed [ OPA_W-1:0] mul_a_r;
  logic signed [ OPB_W-1:0] mul_b_r;
  orm_tgt_op_t              prod_op_r;
  logic signed [PROD_W-1:0] prod_r;
  orm_tgt_op_t              acc_op_r;
  logic signed [ ACC_W-1:0] acc_r;
  orm_tgt_op_t              post_op_r;
  logic signed [ ACC_W-1:0] post_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_op_r  <= '0;
      prod_op_r <= '0;
      acc_op_r  <= '0;
      post_op_r <= '0;
    end else begin
      mul_op_r  <= op;
      prod_op_r <= mul_op_r;
      acc_op_r  <= prod_op_r;
      post_op_r <= acc_op_r.last ? acc_op_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [ACC_W-1:0] term;
    mul_a_r <= op.neg ? -OPA_W'(opa_full) : OPA_W'(opa_full);
    mul_b_r <= OPB_W'(opb_full);
    prod_r  <= PROD_W'(mul_a_r) * PROD_W'(mul_b_r);

    term = ACC_W'(prod_r) <<< prod_op_r.shift;
    if (prod_op_r.valid) begin
      acc_r <= (prod_op_r.first ? '0 : acc_r) + term;
    end

    // rounding shift in two steps: down to one extra bit here, half up below
    case (acc_op_r.post)
      POST_TAP:  post_r <= acc_r >>> (13 + int'(det_exp_r));
      POST_NVAR: post_r <= acc_r >>> (16 + int'(count_exp_r));
      default:   post_r <= acc_r;
    endcase
  end

  // ===========================================================================
  // Write-back
  // ===========================================================================

  logic signed [ACC_W-1:0] rounded;
  logic                    range_fail;
  logic signed [REG_W-1:0] written;
  logic        [      2:0] tap_fail_r;
  logic                    nvar_fail_r;

  always_comb begin
    rounded    = (post_r + ACC_W'(1)) >>> 1;
    range_fail = 1'b0;
    written    = REG_W'(post_r);
    case (post_op_r.post)
      POST_TAP: begin
        if (rounded > ACC_W'(TAP_MAX)) begin
          range_fail = 1'b1;
          written    = REG_W'(TAP_MAX);
        end else if (rounded < -ACC_W'(TAP_MAX + 1)) begin
          range_fail = 1'b1;
          written    = -REG_W'(TAP_MAX + 1);
        end else begin
          written = REG_W'(rounded);
        end
      end
      POST_NVAR: begin
        if (rounded > ACC_W'(NVAR_MAX)) begin
          range_fail = 1'b1;
          written    = REG_W'(NVAR_MAX);
        end else if (rounded < 0) begin
          range_fail = 1'b1;
          written    = '0;
        end else begin
          written = REG_W'(rounded);
        end
      end
      default: begin
        written = REG_W'(post_r);
      end
    endcase
  end

  logic unused_post;
  assign unused_post = ^{post_op_r.valid, post_op_r.first, post_op_r.neg, post_op_r.shift,
                         post_op_r.opa, post_op_r.opb, prod_op_r.neg};

  always_ff @(posedge i_clk) begin
    if (post_op_r.last) begin
      regs[post_op_r.dest] <= written;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SOLVE_RUN && step_r == '0) begin
      tap_fail_r  <= '0;
      nvar_fail_r <= 1'b0;
    end else if (post_op_r.last && range_fail) begin
      case (post_op_r.dest)
        REG_H0:  tap_fail_r[0] <= 1'b1;
        REG_H1:  tap_fail_r[1] <= 1'b1;
        REG_H2:  tap_fail_r[2] <= 1'b1;
        default: nvar_fail_r <= 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Checks and results of a dimension
  // ===========================================================================

  logic pivot_fail;
  logic energy_fail;

  assign pivot_fail = (regs[REG_M22] <<< 2) < regs[REG_NN] || (regs[REG_D3] <<< 2) < regs[REG_ND2];
  assign energy_fail = regs[REG_E] < REG_W'(LS_MIN_ENERGY);
  assign dim_fail = pivot_fail || energy_fail || (|tap_fail_r) || nvar_fail_r;

  always_ff @(posedge i_clk) begin
    if (state_r == SOLVE_IDLE && i_start) begin
      o_set.epoch     <= i_fit.epoch;
      o_set.three_tap <= i_fit.three_tap;
    end
    if (check) begin
      o_set.h[dim_r][0] <= TGT_W'(regs[REG_H0]);
      o_set.h[dim_r][1] <= TGT_W'(regs[REG_H1]);
      o_set.h[dim_r][2] <= TGT_W'(regs[REG_H2]);
      o_set.nvar[dim_r] <= NVAR_W'(regs[REG_NVAR]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SOLVE_IDLE)
  else $error("orm_tgt_solve: fit closed while the previous one is being solved");

  ap_operand_a_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op.valid |-> REG_W'(OPA_W'(opa_full)) == opa_full && opa_full != -(REG_W'(1) <<< (OPA_W - 1)))
  else $error("orm_tgt_solve: first operand out of range");

  ap_operand_b_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op.valid |-> REG_W'(OPB_W'(opb_full)) == opb_full)
  else $error("orm_tgt_solve: second operand out of range");

  ap_plain_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_op_r.last && post_op_r.post == POST_PLAIN |-> ACC_W'(written) == post_r)
  else $error("orm_tgt_solve: sum wider than its register");

  ap_mantissa_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_recip_valid |-> state_r == SOLVE_RUN && step_r < STEP_W'(RECIP_STEP + 10))
  else $error("orm_tgt_solve: reciprocal of the determinant is late");
`endif

endmodule
