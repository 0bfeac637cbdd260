// =============================================================================
// orm_cpr_nrg.sv : pilot errors and error energy for the monitor
// =============================================================================

module orm_cpr_nrg
  import orm_pkg::*;
  import orm_cpr_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  orm_tgt_set_t [            1:0] i_tgt_bank,
    input  logic                           i_valid,
    input  orm_tag_t                       i_tag,
    input  orm_sym_vec_t                   i_x,
    input  orm_sym_vec_t                   i_y,
    output logic         [PILOT_ERR_W-1:0] o_pilot_err,
    output orm_cpr_nrg_t [    NUM_POL-1:0] o_err_energy,
    output orm_cpr_nrg_t [    NUM_POL-1:0] o_ref_energy,
    output logic                           o_pre_valid,
    output orm_cpr_nrg_t [    NUM_POL-1:0] o_pre_err_energy,
    output orm_cpr_nrg_t [    NUM_POL-1:0] o_pre_ref_energy
);

  localparam int ERR_SQ_W = 2 * PERR_W;
  localparam int REF_SQ_W = 2 * REF_W;

  typedef logic signed [PERR_W-1:0] perr_t;

  // ===========================================================================
  // Known positions of the beat
  // ===========================================================================

  // Segment positions 94 and 95 lie in the last beat at both builds.
  orm_tgt_set_t                                                   tgt;
  logic         [NUM_POL-1:0][SYM_PER_CLK-1:0]                    known;
  logic         [NUM_POL-1:0][SYM_PER_CLK-1:0][1:0][TGT_TAPS-1:0] neg;

  assign tgt = i_tgt_bank[i_tag.epoch[0]];

  logic unused_tag;
  assign unused_tag = ^i_tag;

  always_comb begin
    int symbol;
    int first_known;
    known = '0;
    neg   = '0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
        symbol = int'(i_tag.beat) * SYM_PER_CLK + lane;
        if (i_tag.pre) begin
          first_known = tgt.three_tap ? TGT_TAPS - 1 : TGT_TAPS - 2;
          known[pol][lane] = i_tag.matched && symbol >= first_known;
          for (int delay = 0; delay < TGT_TAPS; delay++) begin
            if (symbol >= delay) begin
              neg[pol][lane][0][delay] = orm_cpr_pre_corner(pol, PRE_IDX_W'(symbol - delay)).i_neg;
              neg[pol][lane][1][delay] = orm_cpr_pre_corner(pol, PRE_IDX_W'(symbol - delay)).q_neg;
            end
          end
        end else begin
          // lane positions of the last beat, so the pilot index is constant
          first_known = tgt.three_tap ? SEG_SYM - 1 : SEG_SYM - 2;
          known[pol][lane] = i_tag.last && SEG_SYM - SYM_PER_CLK + lane >= first_known;
          for (int delay = 0; delay < TGT_TAPS; delay++) begin
            if (lane + PILOT_SYM - SYM_PER_CLK - delay >= 0) begin
              neg[pol][lane][0][delay] = i_tag.pilots[pol][lane+PILOT_SYM-SYM_PER_CLK-delay].i_neg;
              neg[pol][lane][1][delay] = i_tag.pilots[pol][lane+PILOT_SYM-SYM_PER_CLK-delay].q_neg;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Errors and references
  // ===========================================================================

  logic                                                   beat_valid_r;
  logic                                                   beat_pre_r;
  logic                                                   beat_first_r;
  logic                                                   beat_report_r;
  perr_t        [NUM_POL-1:0][SYM_PER_CLK-1:0][      1:0] err_r;
  orm_cpr_ref_t [NUM_POL-1:0][SYM_PER_CLK-1:0][      1:0] ref_r;
  logic         [NUM_POL-1:0][SYM_PER_CLK-1:0][      1:0] sign_r;
  logic         [NUM_POL-1:0][SYM_PER_CLK-1:0]            known_r;
  logic         [NUM_POL-1:0][            1:0][TGT_W-1:0] main_tap_r;

  always_ff @(posedge i_clk) begin
    orm_sym_t     symbol;
    orm_cpr_ref_t reference;
    if (i_valid) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
          symbol = (pol == POL_X) ? i_x[lane] : i_y[lane];
          for (int dim = 0; dim < 2; dim++) begin
            reference = orm_cpr_ref(tgt.dim[2*pol+dim].h, neg[pol][lane][dim], tgt.three_tap);
            if (known[pol][lane]) begin
              ref_r[pol][lane][dim] <= reference;
              err_r[pol][lane][dim] <= (PERR_W'(dim == 0 ? symbol.re : symbol.im) <<< 1) -
                  PERR_W'(reference);
            end else begin
              ref_r[pol][lane][dim] <= '0;
              err_r[pol][lane][dim] <= '0;
            end
            sign_r[pol][lane][dim] <= neg[pol][lane][dim][0];
          end
        end
        main_tap_r[pol][0] <= tgt.dim[2*pol].h[0];
        main_tap_r[pol][1] <= tgt.dim[2*pol+1].h[0];
      end
      known_r       <= known;
      beat_pre_r    <= i_tag.pre;
      beat_first_r  <= i_tag.first;
      beat_report_r <= i_tag.last && (!i_tag.pre || (i_tag.matched && i_tag.good));
    end
  end

  // ===========================================================================
  // Squares and decisions
  // ===========================================================================

  logic                                                   sq_valid_r;
  logic                                                   sq_pre_r;
  logic                                                   sq_first_r;
  logic                                                   sq_report_r;
  logic [NUM_POL-1:0][SYM_PER_CLK-1:0][1:0][ERR_SQ_W-1:0] err_sq_r;
  logic [NUM_POL-1:0][SYM_PER_CLK-1:0][1:0][REF_SQ_W-1:0] ref_sq_r;
  logic [NUM_POL-1:0][SYM_PER_CLK-1:0]                    wrong_r;

  always_ff @(posedge i_clk) begin
    logic  [1:0] wrong_dim;
    perr_t       main_tap;
    if (beat_valid_r) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int lane = 0; lane < SYM_PER_CLK; lane++) begin
          for (int dim = 0; dim < 2; dim++) begin
            err_sq_r[pol][lane][dim] <= ERR_SQ_W'(err_r[pol][lane][dim] * err_r[pol][lane][dim]);
            ref_sq_r[pol][lane][dim] <= REF_SQ_W'(ref_r[pol][lane][dim] * ref_r[pol][lane][dim]);
            // a +3 pilot is wrong at Z <= -H0, a -3 pilot at Z >= H0
            main_tap = PERR_W'(signed'(main_tap_r[pol][dim]));
            wrong_dim[dim] = sign_r[pol][lane][dim] ? err_r[pol][lane][dim] >= main_tap :
                err_r[pol][lane][dim] <= -main_tap;
          end
          wrong_r[pol][lane] <= known_r[pol][lane] && !beat_pre_r && (|wrong_dim);
        end
      end
      sq_pre_r    <= beat_pre_r;
      sq_first_r  <= beat_first_r;
      sq_report_r <= beat_report_r;
    end
  end

  // ===========================================================================
  // Beat sums in halves
  // ===========================================================================

  // Each half of the beat is summed alone, because a sum over the whole
  // full-size beat misses the clock. The halves are added with the report.
  localparam int HALF = SYM_PER_CLK / 2;

  logic                                sum_valid_r;
  logic                                sum_pre_r;
  logic                                sum_first_r;
  logic                                sum_report_r;
  orm_cpr_nrg_t [    NUM_POL-1:0][1:0] err_half_r;
  orm_cpr_nrg_t [    NUM_POL-1:0][1:0] ref_half_r;
  logic         [PILOT_ERR_W-1:0]      wrong_count_r;

  always_ff @(posedge i_clk) begin
    orm_cpr_nrg_t                   err_sum;
    orm_cpr_nrg_t                   ref_sum;
    logic         [PILOT_ERR_W-1:0] count;
    if (sq_valid_r) begin
      count = '0;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int half = 0; half < 2; half++) begin
          err_sum = '0;
          ref_sum = '0;
          for (int lane = half * HALF; lane < (half + 1) * HALF; lane++) begin
            for (int dim = 0; dim < 2; dim++) begin
              err_sum += NRG_W'(err_sq_r[pol][lane][dim]);
              ref_sum += NRG_W'(ref_sq_r[pol][lane][dim]);
            end
            count += PILOT_ERR_W'(wrong_r[pol][lane]);
          end
          err_half_r[pol][half] <= err_sum;
          ref_half_r[pol][half] <= ref_sum;
        end
      end
      wrong_count_r <= count;
      sum_pre_r     <= sq_pre_r;
      sum_first_r   <= sq_first_r;
      sum_report_r  <= sq_report_r;
    end
  end

  // ===========================================================================
  // Segment and preamble reports
  // ===========================================================================

  orm_cpr_nrg_t [NUM_POL-1:0] pre_err_r;
  orm_cpr_nrg_t [NUM_POL-1:0] pre_ref_r;

  always_ff @(posedge i_clk) begin
    if (sum_valid_r && !sum_pre_r && sum_report_r) begin
      o_pilot_err <= wrong_count_r;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        o_err_energy[pol] <= err_half_r[pol][0] + err_half_r[pol][1];
        o_ref_energy[pol] <= ref_half_r[pol][0] + ref_half_r[pol][1];
      end
    end
    if (sum_valid_r && sum_pre_r) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        pre_err_r[pol] <= (sum_first_r ? '0 : pre_err_r[pol]) + err_half_r[pol][0] +
            err_half_r[pol][1];
        pre_ref_r[pol] <= (sum_first_r ? '0 : pre_ref_r[pol]) + ref_half_r[pol][0] +
            ref_half_r[pol][1];
      end
    end
  end

  assign o_pre_err_energy = pre_err_r;
  assign o_pre_ref_energy = pre_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      sq_valid_r   <= 1'b0;
      sum_valid_r  <= 1'b0;
      o_pre_valid  <= 1'b0;
    end else begin
      beat_valid_r <= i_valid;
      sq_valid_r   <= beat_valid_r;
      sum_valid_r  <= sq_valid_r;
      o_pre_valid  <= sum_valid_r && sum_pre_r && sum_report_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_pre_report_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_tag.pre && i_tag.last && i_tag.matched && i_tag.good |-> ##PRE_LAT o_pre_valid)
  else $error("orm_cpr_nrg: preamble report not %0d clocks after its last beat", PRE_LAT);
`endif

endmodule
