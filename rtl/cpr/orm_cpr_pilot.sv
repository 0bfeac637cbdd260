// =============================================================================
// orm_cpr_pilot.sv : pilot check, pilot MSE and segment report
// =============================================================================

module orm_cpr_pilot
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  orm_cpr_set_t  [          1:0] i_set,
    input  orm_tgt_set_t  [          1:0] i_tgt_bank,
    input  logic                          i_valid,
    input  orm_tag_t                      i_tag,
    input  orm_sym_vec_t                  i_x,
    input  orm_sym_vec_t                  i_y,
    input  orm_phase_t    [          1:0] i_pilot_phase,
    input  orm_cpr_unit_t                 i_unit,
    output logic                          o_rpt_valid,
    output logic          [SEG_IDX_W-1:0] o_rpt_seg,
    output logic          [  EPOCH_W-1:0] o_rpt_epoch,
    output logic                          o_rpt_good,
    output logic                          o_slip,
    output logic                          o_pilot_valid,
    output logic                          o_pilot_fail,
    output logic          [    MSE_W-1:0] o_pilot_mse,
    output orm_phase_t    [          1:0] o_rpt_phase,
    output logic                          o_track_valid,
    output logic signed   [  PHASE_W-1:0] o_track_err
);

  localparam int KNOWN   = 2;
  localparam int TERMS   = KNOWN * NUM_POL * 2;
  localparam int SQ_W    = 2 * PERR_W;
  localparam int SSE_W   = SQ_W + $clog2(TERMS);
  localparam int SHIFT_3 = 2 * TGT_FRAC - MSE_FRAC + 1;

  typedef struct packed {
    logic [SEG_IDX_W-1:0] seg;
    logic [EPOCH_W-1:0]   epoch;
    logic                 good;
    logic                 three_tap;
    logic [THR_W-1:0]     thr;
    logic [QUARTER_W-1:0] phase_thr;
    orm_phase_t [1:0]     phase;
    orm_cpr_unit_t        unit;
  } info_t;

  typedef logic signed [PERR_W-1:0] perr_t;
  typedef logic signed [PHASE_W-1:0] track_t;
  typedef logic [PHASE_W:0] track_mag_t;

  // ===========================================================================
  // Pilot errors at symbols 94 and 95
  // ===========================================================================

  orm_tgt_set_t tgt;
  logic         segment_end;

  assign tgt = i_tgt_bank[i_tag.epoch[0]];

  logic unused_tag;
  assign unused_tag  = ^i_tag;
  assign segment_end = i_valid && i_tag.last && !i_tag.pre;

  logic   err_valid_r;
  perr_t  err_r       [NUM_POL][KNOWN][2];
  info_t  err_info_r;
  track_t err_track_r;

  always_ff @(posedge i_clk) begin
    orm_sym_t                    symbol;
    logic         [TGT_TAPS-1:0] neg_i;
    logic         [TGT_TAPS-1:0] neg_q;
    orm_cpr_ref_t                ref_i;
    orm_cpr_ref_t                ref_q;
    int                          newest;
    if (segment_end) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int known = 0; known < KNOWN; known++) begin
          newest = PILOT_SYM - KNOWN + known;
          for (int delay = 0; delay < TGT_TAPS; delay++) begin
            neg_i[delay] = (newest >= delay) ? i_tag.pilots[pol][newest-delay].i_neg : 1'b0;
            neg_q[delay] = (newest >= delay) ? i_tag.pilots[pol][newest-delay].q_neg : 1'b0;
          end
          ref_i  = orm_cpr_ref(tgt.dim[2*pol].h, neg_i, tgt.three_tap);
          ref_q  = orm_cpr_ref(tgt.dim[2*pol+1].h, neg_q, tgt.three_tap);
          symbol = (pol == POL_X) ? i_x[SYM_PER_CLK-KNOWN+known] : i_y[SYM_PER_CLK-KNOWN+known];
          err_r[pol][known][0] <= (PERR_W'(symbol.re) <<< 1) - PERR_W'(ref_i);
          err_r[pol][known][1] <= (PERR_W'(symbol.im) <<< 1) - PERR_W'(ref_q);
        end
      end
      err_info_r <= '{
          seg: i_tag.seg,
          epoch: i_tag.epoch,
          good: i_tag.good,
          three_tap: tgt.three_tap,
          thr: i_set[i_tag.epoch[0]].pilot_thr,
          phase_thr: i_set[i_tag.epoch[0]].phase_thr,
          phase: i_pilot_phase,
          unit: i_unit
      };

      // a confirmed slip is measured from its new quadrant
      err_track_r <= i_unit.track ?
          track_t'(i_unit.track_err - {i_unit.quadrant, QUARTER_W'(0)}) : '0;
    end
  end

  // ===========================================================================
  // Squares and sum
  // ===========================================================================

  logic                  sq_valid_r;
  logic       [SQ_W-1:0] sq_r           [TERMS];
  info_t                 sq_info_r;
  track_t                sq_track_r;
  track_mag_t            sq_track_mag_r;

  always_ff @(posedge i_clk) begin
    int index;
    if (err_valid_r) begin
      index = 0;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int known = 0; known < KNOWN; known++) begin
          for (int dim = 0; dim < 2; dim++) begin
            // symbol 94 is known only for the 2-tap target
            if (known == 0 && err_info_r.three_tap) begin
              sq_r[index] <= '0;
            end else begin
              sq_r[index] <= SQ_W'(err_r[pol][known][dim] * err_r[pol][known][dim]);
            end
            index++;
          end
        end
      end
      sq_info_r      <= err_info_r;
      sq_track_r     <= err_track_r;
      sq_track_mag_r <= err_track_r[PHASE_W-1] ? track_mag_t'(-err_track_r) :
          track_mag_t'(err_track_r);
    end
  end

  logic              sse_valid_r;
  logic  [SSE_W-1:0] sse_r;
  info_t             sse_info_r;
  track_t            sse_track_r;
  logic              sse_track_fail_r;

  always_ff @(posedge i_clk) begin
    logic [SSE_W-1:0] sum;
    if (sq_valid_r) begin
      sum = '0;
      for (int index = 0; index < TERMS; index++) begin
        sum += SSE_W'(sq_r[index]);
      end
      sse_r            <= sum;
      sse_info_r       <= sq_info_r;
      sse_track_r      <= sq_track_r;
      sse_track_fail_r <= sq_info_r.unit.track &&
          (sq_track_mag_r > track_mag_t'(sq_info_r.phase_thr));
    end
  end

  // ===========================================================================
  // Mean, check and report
  // ===========================================================================

  // mean over 2 (3 taps) or 4 (2 taps) terms, from 14 to 10 fraction bits
  logic [  SSE_W:0] mse_wide;
  logic [MSE_W-1:0] mse;

  assign mse_wide = sse_info_r.three_tap ?
      ((SSE_W + 1)'(sse_r) + (SSE_W + 1)'(1 << (SHIFT_3 - 1))) >> SHIFT_3 :
      ((SSE_W + 1)'(sse_r) + (SSE_W + 1)'(1 << SHIFT_3)) >> (SHIFT_3 + 1);
  assign mse = (mse_wide > (SSE_W + 1)'({MSE_W{1'b1}})) ? '1 : MSE_W'(mse_wide);

  logic unused_phase_thr;
  assign unused_phase_thr = ^sse_info_r.phase_thr;

  always_ff @(posedge i_clk) begin
    if (sse_valid_r) begin
      o_rpt_seg     <= sse_info_r.seg;
      o_rpt_epoch   <= sse_info_r.epoch;
      o_rpt_good    <= sse_info_r.good;
      o_slip        <= sse_info_r.unit.slip;
      o_pilot_fail  <= (mse > sse_info_r.thr) || sse_track_fail_r;
      o_pilot_mse   <= mse;
      o_rpt_phase   <= sse_info_r.phase;
      o_track_valid <= sse_info_r.unit.track;
      o_track_err   <= sse_track_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r   <= 1'b0;
      sq_valid_r    <= 1'b0;
      sse_valid_r   <= 1'b0;
      o_rpt_valid   <= 1'b0;
      o_pilot_valid <= 1'b0;
    end else begin
      err_valid_r   <= segment_end;
      sq_valid_r    <= err_valid_r;
      sse_valid_r   <= sq_valid_r;
      o_rpt_valid   <= sse_valid_r;
      o_pilot_valid <= sse_valid_r && sse_info_r.good && sse_info_r.unit.checked;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a phase test needs the raw phase of the segment's own boundary
  ap_track_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sse_valid_r && sse_info_r.unit.track |-> sse_info_r.unit.checked)
  else $error("orm_cpr_pilot: phase test without a raw boundary phase");

  ap_track_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rpt_valid && !o_track_valid |-> o_track_err == '0)
  else $error("orm_cpr_pilot: track error without a phase test");
`endif

endmodule
