// =============================================================================
// orm_frm.sv : superframe sync, symbol alignment and tagging
// =============================================================================

module orm_frm
  import orm_pkg::*;
  import orm_frm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  orm_cfg_t                        i_cfg,
    input  logic                            i_valid,
    input  orm_rx_vec_t                     i_x,
    input  orm_rx_vec_t                     i_y,
    input  logic                            i_los,
    input  logic                            i_blank,
    input  logic                            i_pilot_valid,
    input  logic                            i_pilot_fail,
    input  logic            [SEG_IDX_W-1:0] i_pilot_seg,
    input  logic            [  EPOCH_W-1:0] i_pilot_epoch,
    output logic                            o_valid,
    output orm_tag_t                        o_tag,
    output orm_rx_vec_t                     o_x,
    output orm_rx_vec_t                     o_y,
    output logic                            o_sf_start,
    output orm_sync_state_e                 o_sync_state,
    output logic                            o_corr_valid,
    output orm_corr_t                       o_corr_re,
    output orm_corr_t                       o_corr_im,
    output logic                            o_ev_relock,
    output logic                            o_ev_missed,
    output logic                            o_ev_lof,
    output logic                            o_stream_end
);

  logic           [SYM_PER_CLK-1:0] pass;
  logic           [SYM_PER_CLK-1:0] peak;
  orm_corr_pair_t [SYM_PER_CLK-1:0] corr;
  orm_offset_t                      offset;
  orm_rx_vec_t                      gate_x;
  orm_rx_vec_t                      gate_y;
  logic           [   GATE_DEPTH:0] line_flags;
  orm_pilot_run_t [    NUM_POL-1:0] pilots;
  logic                             prbs_load;
  logic                             prbs_next;
  logic                             prbs_busy;
  orm_gate_t                        gate;
  logic                             check_valid;
  logic                             check_fail;

  // The framer reads the correlation threshold, the LFSR fields and the pilot run
  logic                             unused_cfg;

  assign unused_cfg = ^i_cfg;

  // ===========================================================================
  // Correlator
  // ===========================================================================

  orm_frm_corr u_corr (
      .i_clk     (i_clk),
      .i_corr_thr(i_cfg.corr_thr),
      .i_valid   (i_valid),
      .i_x       (i_x),
      .i_y       (i_y),
      .o_pass    (pass),
      .o_peak    (peak),
      .o_corr    (corr)
  );

  // ===========================================================================
  // Delay line and alignment
  // ===========================================================================

  orm_frm_align u_align (
      .i_clk   (i_clk),
      .i_valid (i_valid),
      .i_x     (i_x),
      .i_y     (i_y),
      .i_flag  (i_los || i_blank),
      .i_offset(offset),
      .o_x     (gate_x),
      .o_y     (gate_y),
      .o_flags (line_flags)
  );

  // ===========================================================================
  // Pilot PRBS
  // ===========================================================================

  orm_frm_prbs u_prbs (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_len   (i_cfg.prbs_len),
      .i_taps  (i_cfg.prbs_taps),
      .i_seed_x(i_cfg.prbs_seed_x),
      .i_seed_y(i_cfg.prbs_seed_y),
      .i_load  (prbs_load),
      .i_next  (prbs_next),
      .o_pilots(pilots),
      .o_busy  (prbs_busy)
  );

  // ===========================================================================
  // Pilot checks
  // ===========================================================================

  orm_frm_pchk u_pchk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pilot_valid(i_pilot_valid),
      .i_pilot_fail (i_pilot_fail),
      .i_pilot_seg  (i_pilot_seg),
      .i_pilot_epoch(i_pilot_epoch),
      .i_valid      (i_valid),
      .i_gate       (gate),
      .o_check_valid(check_valid),
      .o_check_fail (check_fail)
  );

  // ===========================================================================
  // Sync state machine and tags
  // ===========================================================================

  orm_frm_sync u_sync (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lof_pilot_run(i_cfg.lof_pilot_run),
      .i_valid        (i_valid),
      .i_pass         (pass),
      .i_peak         (peak),
      .i_corr         (corr),
      .i_x            (gate_x),
      .i_y            (gate_y),
      .i_flags        (line_flags),
      .o_offset       (offset),
      .i_pilots       (pilots),
      .o_prbs_load    (prbs_load),
      .o_prbs_next    (prbs_next),
      .i_pilot_valid  (check_valid),
      .i_pilot_fail   (check_fail),
      .o_gate         (gate),
      .o_valid        (o_valid),
      .o_tag          (o_tag),
      .o_x            (o_x),
      .o_y            (o_y),
      .o_sf_start     (o_sf_start),
      .o_sync_state   (o_sync_state),
      .o_corr_valid   (o_corr_valid),
      .o_corr_re      (o_corr_re),
      .o_corr_im      (o_corr_im),
      .o_ev_relock    (o_ev_relock),
      .o_ev_missed    (o_ev_missed),
      .o_ev_lof       (o_ev_lof),
      .o_stream_end   (o_stream_end)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_pilots_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prbs_next |-> !prbs_busy)
  else $error("orm_frm: segment started before its pilots were ready");
`endif

endmodule
