// =============================================================================
// orm_top.sv : Ormoc-MLSE receiver back end, top level
// =============================================================================

module orm_top
  import orm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Samples
    input logic        i_rx_valid,
    input orm_rx_vec_t i_rx_x,
    input orm_rx_vec_t i_rx_y,

    // LLR stream
    output logic                   o_axis_tvalid,
    input  logic                   i_axis_tready,
    output logic [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                   o_axis_tlast,
    output logic [AXIS_USER_W-1:0] o_axis_tuser,

    // Registers
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq
);

  // ===========================================================================
  // Reset distribution
  // ===========================================================================

  localparam int RST_IN = 0;
  localparam int RST_FRM = 1;
  localparam int RST_CFO = 2;
  localparam int RST_MEQ = 3;
  localparam int RST_TAP = 4;
  localparam int RST_CPR = 5;
  localparam int RST_TGT = 6;
  localparam int RST_BCJR = 7;
  localparam int RST_LLR = 8;
  localparam int RST_MON = 9;
  localparam int RST_CSR = 10;
  localparam int RST_TOP = 11;
  localparam int NUM_RST = 12;

  logic [NUM_RST-1:0] rst_n;

  orm_reset_pipe #(
      .STAGES (RESET_CLOCKS),
      .OUTPUTS(NUM_RST)
  ) u_reset_pipe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // ===========================================================================
  // Configuration and status
  // ===========================================================================

  orm_cfg_t                                  cfg;
  logic                                      ctrl_enable;
  logic                                      retrain_req;
  logic                                      cnt_clear;
  orm_mon_pkg::orm_mon_event_t               event_vec;
  orm_mon_pkg::orm_mon_count_t               count_vec;
  orm_mon_pkg::orm_mon_cfg_t                 mon_cfg;
  orm_mon_pkg::orm_mon_snap_t                mon_snap;
  orm_mon_pkg::orm_mon_irq_t                 mon_irq;
  logic                                      chain_empty;
  logic                        [EPOCH_W-1:0] sf_epoch_r;

  // ===========================================================================
  // Input
  // ===========================================================================

  logic                                      in_valid;
  orm_rx_vec_t                               in_x;
  orm_rx_vec_t                               in_y;
  logic                                      in_los;
  logic                                      in_blank;
  logic                                      in_los_event;
  logic                                      in_blank_event;
  orm_in_pkg::orm_pwr_t                      in_pwr_x;
  orm_in_pkg::orm_pwr_t                      in_pwr_y;

  // A disabled block sees every beat as a bubble
  orm_in u_in (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n[RST_IN]),
      .i_cfg        (cfg),
      .i_rx_valid   (i_rx_valid & ctrl_enable),
      .i_rx_x       (i_rx_x),
      .i_rx_y       (i_rx_y),
      .o_valid      (in_valid),
      .o_x          (in_x),
      .o_y          (in_y),
      .o_los        (in_los),
      .o_blank      (in_blank),
      .o_los_event  (in_los_event),
      .o_blank_event(in_blank_event),
      .o_pwr_x      (in_pwr_x),
      .o_pwr_y      (in_pwr_y)
  );

  // ===========================================================================
  // Framer
  // ===========================================================================

  logic                                   frm_valid;
  orm_tag_t                               frm_tag;
  orm_rx_vec_t                            frm_x;
  orm_rx_vec_t                            frm_y;
  logic                                   frm_sf_start;
  orm_sync_state_e                        frm_sync_state;
  logic                                   frm_corr_valid;
  orm_frm_pkg::orm_corr_t                 frm_corr_re;
  orm_frm_pkg::orm_corr_t                 frm_corr_im;
  logic                                   frm_ev_relock;
  logic                                   frm_ev_missed;
  logic                                   frm_ev_lof;
  logic                                   frm_stream_end;

  logic                                   cpr_pilot_valid;
  logic                                   cpr_pilot_fail;
  logic                   [SEG_IDX_W-1:0] cpr_rpt_seg;
  logic                   [  EPOCH_W-1:0] cpr_rpt_epoch;
  logic                                   tap_pilot_hold;

  orm_frm u_frm (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n[RST_FRM]),
      .i_cfg        (cfg),
      .i_valid      (in_valid),
      .i_x          (in_x),
      .i_y          (in_y),
      .i_los        (in_los),
      .i_blank      (in_blank),
      .i_pilot_valid(cpr_pilot_valid && !tap_pilot_hold),
      .i_pilot_fail (cpr_pilot_fail),
      .i_pilot_seg  (cpr_rpt_seg),
      .i_pilot_epoch(cpr_rpt_epoch),
      .o_valid      (frm_valid),
      .o_tag        (frm_tag),
      .o_x          (frm_x),
      .o_y          (frm_y),
      .o_sf_start   (frm_sf_start),
      .o_sync_state (frm_sync_state),
      .o_corr_valid (frm_corr_valid),
      .o_corr_re    (frm_corr_re),
      .o_corr_im    (frm_corr_im),
      .o_ev_relock  (frm_ev_relock),
      .o_ev_missed  (frm_ev_missed),
      .o_ev_lof     (frm_ev_lof),
      .o_stream_end (frm_stream_end)
  );

  // ===========================================================================
  // Frequency offset and NCO
  // ===========================================================================

  logic                                   cfo_valid;
  orm_tag_t                               cfo_tag;
  orm_drot_vec_t                          cfo_x;
  orm_drot_vec_t                          cfo_y;
  logic                                   cfo_stream_end;
  logic                                   cfo_coarse_valid;
  orm_cfo_pkg::orm_freq_t                 cfo_coarse_df;
  logic                   [  EPOCH_W-1:0] cfo_coarse_epoch;
  orm_cfo_pkg::orm_freq_t                 cfo_freq;
  logic                                   cfo_ev_coarse;

  logic                                   tap_coarse_req;
  logic                                   cpr_drift_valid;
  logic signed            [  PHASE_W-1:0] cpr_drift;
  logic                   [SEG_IDX_W-1:0] cpr_drift_seg;
  logic                   [  EPOCH_W-1:0] cpr_drift_epoch;
  logic                                   cpr_drift_good;

  orm_cfo u_cfo (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n[RST_CFO]),
      .i_cfg         (cfg),
      .i_valid       (frm_valid),
      .i_tag         (frm_tag),
      .i_x           (frm_x),
      .i_y           (frm_y),
      .i_sync_state  (frm_sync_state),
      .i_coarse_req  (tap_coarse_req),
      .i_drift_valid (cpr_drift_valid),
      .i_drift       (cpr_drift),
      .i_drift_id    ({cpr_drift_epoch, cpr_drift_seg}),
      .i_drift_good  (cpr_drift_good),
      .o_valid       (cfo_valid),
      .o_tag         (cfo_tag),
      .o_x           (cfo_x),
      .o_y           (cfo_y),
      .o_stream_end  (cfo_stream_end),
      .o_coarse_valid(cfo_coarse_valid),
      .o_coarse_df   (cfo_coarse_df),
      .o_coarse_epoch(cfo_coarse_epoch),
      .o_freq        (cfo_freq),
      .o_ev_coarse   (cfo_ev_coarse)
  );

  // ===========================================================================
  // Equalizer and its adaptation
  // ===========================================================================

  logic                                              tap_sb_wr;
  orm_tap_set_t                                      tap_sb_taps;
  logic                                              tap_swap_req;
  orm_cfo_pkg::orm_seg_id_t                          tap_swap_id;
  logic                                              tap_swap_good;
  logic                                              tap_retrain;
  logic                                              tap_ev_acq_done;
  logic                                              tap_ev_acq_fail;
  logic                                              tap_ev_diverge;
  logic                     [orm_tap_pkg::MSE_W-1:0] tap_mse;

  logic                                              meq_swap_ack;
  logic                                              meq_valid;
  orm_tag_t                                          meq_tag;
  orm_sym_vec_t                                      meq_x;
  orm_sym_vec_t                                      meq_y;
  logic                                              meq_stream_end;
  logic                                              meq_acq_good;
  logic                                              meq_rgr_valid;
  orm_cfo_pkg::orm_seg_id_t                          meq_rgr_id;
  orm_meq_pkg::orm_rgr_win_t                         meq_rgr_x;
  orm_meq_pkg::orm_rgr_win_t                         meq_rgr_y;

  orm_meq u_meq (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n[RST_MEQ]),
      .i_valid     (cfo_valid),
      .i_tag       (cfo_tag),
      .i_x         (cfo_x),
      .i_y         (cfo_y),
      .i_stream_end(cfo_stream_end),
      .i_sb_wr     (tap_sb_wr),
      .i_sb_taps   (tap_sb_taps),
      .i_swap_req  (tap_swap_req),
      .i_swap_id   (tap_swap_id),
      .i_swap_good (tap_swap_good),
      .o_swap_ack  (meq_swap_ack),
      .o_valid     (meq_valid),
      .o_tag       (meq_tag),
      .o_x         (meq_x),
      .o_y         (meq_y),
      .o_stream_end(meq_stream_end),
      .o_acq_good  (meq_acq_good),
      .o_rgr_valid (meq_rgr_valid),
      .o_rgr_id    (meq_rgr_id),
      .o_rgr_x     (meq_rgr_x),
      .o_rgr_y     (meq_rgr_y)
  );

  // ===========================================================================
  // Carrier phase and target
  // ===========================================================================

  orm_tgt_set_t              [                         1:0] tgt_bank;
  orm_tap_pkg::orm_trk_tgt_t [                         1:0] tgt_trk_bank;
  logic                                                     tgt_ev_fail;

  logic                                                     cpr_valid;
  orm_tag_t                                                 cpr_tag;
  orm_sym_vec_t                                             cpr_x;
  orm_sym_vec_t                                             cpr_y;
  orm_phase_vec_t                                           cpr_phase;
  logic                                                     cpr_rpt_valid;
  logic                                                     cpr_rpt_good;
  logic                                                     cpr_slip;
  logic                      [      orm_cpr_pkg::MSE_W-1:0] cpr_pilot_mse;
  orm_cpr_pkg::orm_phase_t   [                         1:0] cpr_rpt_phase;
  logic                      [orm_cpr_pkg::PILOT_ERR_W-1:0] cpr_pilot_err;
  logic                                                     cpr_track_valid;
  logic signed               [                 PHASE_W-1:0] cpr_track_err;
  orm_cpr_pkg::orm_cpr_nrg_t [                 NUM_POL-1:0] cpr_err_energy;
  orm_cpr_pkg::orm_cpr_nrg_t [                 NUM_POL-1:0] cpr_ref_energy;
  logic                                                     cpr_pre_valid;
  orm_cpr_pkg::orm_cpr_nrg_t [                 NUM_POL-1:0] cpr_pre_err_energy;
  orm_cpr_pkg::orm_cpr_nrg_t [                 NUM_POL-1:0] cpr_pre_ref_energy;

  orm_cpr u_cpr (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n[RST_CPR]),
      .i_cfg           (cfg),
      .i_valid         (meq_valid),
      .i_tag           (meq_tag),
      .i_x             (meq_x),
      .i_y             (meq_y),
      .i_stream_end    (meq_stream_end),
      .i_tgt_bank      (tgt_bank),
      .o_valid         (cpr_valid),
      .o_tag           (cpr_tag),
      .o_x             (cpr_x),
      .o_y             (cpr_y),
      .o_phase         (cpr_phase),
      .o_rpt_valid     (cpr_rpt_valid),
      .o_rpt_seg       (cpr_rpt_seg),
      .o_rpt_epoch     (cpr_rpt_epoch),
      .o_rpt_good      (cpr_rpt_good),
      .o_drift_valid   (cpr_drift_valid),
      .o_drift         (cpr_drift),
      .o_drift_seg     (cpr_drift_seg),
      .o_drift_epoch   (cpr_drift_epoch),
      .o_drift_good    (cpr_drift_good),
      .o_slip          (cpr_slip),
      .o_pilot_valid   (cpr_pilot_valid),
      .o_pilot_fail    (cpr_pilot_fail),
      .o_pilot_mse     (cpr_pilot_mse),
      .o_rpt_phase     (cpr_rpt_phase),
      .o_pilot_err     (cpr_pilot_err),
      .o_track_valid   (cpr_track_valid),
      .o_track_err     (cpr_track_err),
      .o_err_energy    (cpr_err_energy),
      .o_ref_energy    (cpr_ref_energy),
      .o_pre_valid     (cpr_pre_valid),
      .o_pre_err_energy(cpr_pre_err_energy),
      .o_pre_ref_energy(cpr_pre_ref_energy)
  );

  orm_tgt u_tgt (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n[RST_TGT]),
      .i_cfg      (cfg),
      .i_valid    (meq_valid),
      .i_tag      (meq_tag),
      .i_rot_valid(cpr_valid),
      .i_rot_tag  (cpr_tag),
      .i_rot_x    (cpr_x),
      .i_rot_y    (cpr_y),
      .i_acq_good (meq_acq_good),
      .o_tgt_bank (tgt_bank),
      .o_trk_bank (tgt_trk_bank),
      .o_ev_fail  (tgt_ev_fail)
  );

  // ===========================================================================
  // Detector array
  // ===========================================================================

  orm_sym_vec_t  [NUM_POL-1:0] bcjr_sym;
  logic                        bcjr_valid;
  orm_tag_t                    bcjr_tag;
  orm_symm_vec_t [NUM_DIM-1:0] bcjr_symm;
  logic                        bcjr_drop;
  orm_dec_vec_t  [NUM_DIM-1:0] bcjr_dec;
  logic          [       15:0] bcjr_drop_count;

  assign bcjr_sym[POL_X] = cpr_x;
  assign bcjr_sym[POL_Y] = cpr_y;

  orm_bcjr u_bcjr (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n[RST_BCJR]),
      .i_valid     (cpr_valid),
      .i_tag       (cpr_tag),
      .i_sym       (bcjr_sym),
      .i_tgt_bank  (tgt_bank),
      .o_valid     (bcjr_valid),
      .o_tag       (bcjr_tag),
      .o_symm      (bcjr_symm),
      .o_dec       (bcjr_dec),
      .o_drop      (bcjr_drop),
      .o_drop_count(bcjr_drop_count)
  );

  // ===========================================================================
  // Tap adaptation
  // ===========================================================================

  // Tap adaptation sits after orm_cpr and orm_bcjr, whose rotated symbols,
  // reports and decisions it reads.
  orm_tap u_tap (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n[RST_TAP]),
      .i_cfg         (cfg),
      .i_valid       (cfo_valid),
      .i_tag         (cfo_tag),
      .i_x           (cfo_x),
      .i_y           (cfo_y),
      .i_stream_end  (cfo_stream_end),
      .i_coarse_valid(cfo_coarse_valid),
      .i_coarse_df   (cfo_coarse_df),
      .i_coarse_epoch(cfo_coarse_epoch),
      .o_sb_wr       (tap_sb_wr),
      .o_sb_taps     (tap_sb_taps),
      .o_swap_req    (tap_swap_req),
      .o_swap_id     (tap_swap_id),
      .o_swap_good   (tap_swap_good),
      .i_swap_ack    (meq_swap_ack),
      .i_rgr_valid   (meq_rgr_valid),
      .i_rgr_id      (meq_rgr_id),
      .i_rgr_x       (meq_rgr_x),
      .i_rgr_y       (meq_rgr_y),
      .i_rot_valid   (cpr_valid),
      .i_rot_tag     (cpr_tag),
      .i_rot_x       (cpr_x),
      .i_rot_y       (cpr_y),
      .i_rot_phase   (cpr_phase),
      .i_rpt_valid   (cpr_rpt_valid),
      .i_rpt_seg     (cpr_rpt_seg),
      .i_rpt_epoch   (cpr_rpt_epoch),
      .i_rpt_good    (cpr_rpt_good),
      .i_rpt_slip    (cpr_slip),
      .i_rpt_phase   (cpr_rpt_phase),
      .i_pilot_mse   (cpr_pilot_mse),
      .i_dec_valid   (bcjr_valid),
      .i_dec_tag     (bcjr_tag),
      .i_dec         (bcjr_dec),
      .i_trk_bank    (tgt_trk_bank),
      .i_retrain_req (retrain_req),
      .o_coarse_req  (tap_coarse_req),
      .o_retrain     (tap_retrain),
      .o_ev_acq_done (tap_ev_acq_done),
      .o_ev_acq_fail (tap_ev_acq_fail),
      .o_ev_diverge  (tap_ev_diverge),
      .o_pilot_hold  (tap_pilot_hold),
      .o_mse         (tap_mse)
  );

  // ===========================================================================
  // Bit LLRs and output FIFO
  // ===========================================================================

  logic llr_drop;

  orm_llr u_llr (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n[RST_LLR]),
      .i_cfg        (cfg),
      .i_valid      (bcjr_valid),
      .i_tag        (bcjr_tag),
      .i_symm       (bcjr_symm),
      .i_eng_drop   (bcjr_drop),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .o_axis_tuser (o_axis_tuser),
      .o_drop       (llr_drop)
  );

  // ===========================================================================
  // Events, counters and registers
  // ===========================================================================

  logic retrain_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n[RST_TOP]) begin
      retrain_r <= 1'b0;
    end else begin
      retrain_r <= tap_retrain;
    end
  end

  always_comb begin
    event_vec                             = '0;
    event_vec[orm_mon_pkg::EV_RELOCK]     = frm_ev_relock;
    event_vec[orm_mon_pkg::EV_LOF]        = frm_ev_lof;
    event_vec[orm_mon_pkg::EV_MISSED]     = frm_ev_missed;
    event_vec[orm_mon_pkg::EV_DROP]       = llr_drop;
    event_vec[orm_mon_pkg::EV_LOS]        = in_los_event;
    event_vec[orm_mon_pkg::EV_BLANK]      = in_blank_event;
    event_vec[orm_mon_pkg::EV_RETRAIN]    = tap_retrain & ~retrain_r;
    event_vec[orm_mon_pkg::EV_ACQ_FAIL]   = tap_ev_acq_fail;
    event_vec[orm_mon_pkg::EV_SLIP]       = cpr_rpt_valid & cpr_slip;
    event_vec[orm_mon_pkg::EV_ENG_DROP]   = bcjr_drop;
    event_vec[orm_mon_pkg::EV_PILOT_FAIL] = cpr_pilot_valid & cpr_pilot_fail;
    event_vec[orm_mon_pkg::EV_DIVERGE]    = tap_ev_diverge;
    event_vec[orm_mon_pkg::EV_TGT_FAIL]   = tgt_ev_fail;
  end

  orm_mon u_mon (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n[RST_MON]),
      .i_event         (event_vec),
      .i_clear         (cnt_clear),
      .i_cfg           (mon_cfg),
      .i_rpt_valid     (cpr_rpt_valid),
      .i_rpt_seg       (cpr_rpt_seg),
      .i_rpt_good      (cpr_rpt_good),
      .i_pilot_err     (cpr_pilot_err),
      .i_seg_err_energy(cpr_err_energy),
      .i_seg_ref_energy(cpr_ref_energy),
      .i_pre_valid     (cpr_pre_valid),
      .i_pre_err_energy(cpr_pre_err_energy),
      .i_pre_ref_energy(cpr_pre_ref_energy),
      .o_count         (count_vec),
      .o_snap          (mon_snap),
      .o_snap_irq      (mon_irq)
  );

  orm_csr u_csr (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n[RST_CSR]),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_cfg        (cfg),
      .o_ctrl_enable(ctrl_enable),
      .o_retrain_req(retrain_req),
      .o_cnt_clear  (cnt_clear),
      .o_irq        (o_irq),
      .o_mon_cfg    (mon_cfg),
      .i_sf_start   (frm_sf_start),
      .i_chain_empty(chain_empty),
      .i_epoch      (sf_epoch_r),
      .i_sync_state (frm_sync_state),
      .i_los        (in_los),
      .i_blank      (in_blank),
      .i_acquired   (meq_acq_good),
      .i_retraining (tap_retrain),
      .i_pwr_x      (in_pwr_x),
      .i_pwr_y      (in_pwr_y),
      .i_event      (event_vec),
      .i_count      (count_vec),
      .i_snap       (mon_snap),
      .i_mon_irq    (mon_irq)
  );

  // ===========================================================================
  // Superframe epoch and empty chain
  // ===========================================================================

  // The chain counts as empty once the framer hunts and no beat has crossed
  // any link for CHAIN_IDLE clocks, which is longer than the deepest unit.
  localparam int CHAIN_IDLE = 1024;
  localparam int CHAIN_IDLE_W = $clog2(CHAIN_IDLE + 1);

  logic                    link_busy;
  logic [CHAIN_IDLE_W-1:0] idle_count_r;

  assign link_busy = frm_sf_start | frm_valid | cfo_valid | meq_valid | cpr_valid | bcjr_valid
                   | (frm_sync_state != SYNC_HUNT);

  always_ff @(posedge i_clk) begin
    if (!rst_n[RST_TOP]) begin
      idle_count_r <= CHAIN_IDLE_W'(CHAIN_IDLE);
      sf_epoch_r   <= '0;
    end else begin
      if (link_busy) begin
        idle_count_r <= '0;
      end else if (idle_count_r != CHAIN_IDLE_W'(CHAIN_IDLE)) begin
        idle_count_r <= idle_count_r + 1'b1;
      end
      if (frm_valid && frm_tag.pre && frm_tag.first) begin
        sf_epoch_r <= frm_tag.epoch;
      end
    end
  end

  assign chain_empty = ~link_busy & (idle_count_r == CHAIN_IDLE_W'(CHAIN_IDLE));

  // ===========================================================================
  // Unused observation outputs
  // ===========================================================================

  logic unused;
  assign unused = ^{frm_corr_valid, frm_corr_re, frm_corr_im, frm_stream_end, cfo_freq,
                    cfo_ev_coarse, tap_ev_acq_done, tap_mse, cpr_track_valid, cpr_track_err,
                    bcjr_drop_count};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // LLR stream packet state
  localparam int LAST_KEEP_BYTES = LAST_DATA_SYMS * LLR_PER_SYM * LLR_W / 8;
  localparam logic [AXIS_KEEP_W-1:0] LAST_KEEP = AXIS_KEEP_W'((64'(1) << LAST_KEEP_BYTES) - 1);

  int unsigned                   axis_beat_r;
  logic        [AXIS_USER_W-1:0] axis_user_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n[RST_LLR]) begin
      axis_beat_r <= 0;
    end else if (o_axis_tvalid && i_axis_tready) begin
      axis_beat_r <= o_axis_tlast ? 0 : axis_beat_r + 1;
    end
    if (o_axis_tvalid && i_axis_tready && axis_beat_r == 0) begin
      axis_user_r <= o_axis_tuser;
    end
  end

  // The end of stream that orm_cfo finds at its input is the framer's own mark,
  // one for one and in order.
  logic end_pending_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n[RST_FRM] || !rst_n[RST_CFO]) begin
      end_pending_r <= 1'b0;
    end else if (frm_stream_end) begin
      end_pending_r <= 1'b1;
    end else if (cfo_stream_end) begin
      end_pending_r <= 1'b0;
    end
  end

  ap_stream_end_marked :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_FRM] || !rst_n[RST_CFO])
    !(frm_stream_end && end_pending_r) && (!cfo_stream_end || end_pending_r))
  else $error("orm_top: end of stream in orm_cfo and the framer's mark disagree");

  ap_axis_held :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_LLR])
    o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid
      && $stable(
      {o_axis_tdata, o_axis_tkeep, o_axis_tlast, o_axis_tuser}
  ))
  else $error("orm_top: stream beat changed or withdrawn before TREADY");

  ap_axis_last :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_LLR])
    o_axis_tvalid |-> o_axis_tlast == (axis_beat_r == OUT_BEATS - 1))
  else $error("orm_top: TLAST not on beat %0d of the packet", OUT_BEATS - 1);

  ap_axis_keep :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_LLR])
    o_axis_tvalid |-> o_axis_tkeep == (o_axis_tlast ? LAST_KEEP : '1))
  else $error("orm_top: TKEEP does not match the beat");

  ap_axis_unused_zero :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_LLR])
    o_axis_tvalid && o_axis_tlast |-> (o_axis_tdata >> (8 * LAST_KEEP_BYTES)) == '0)
  else $error("orm_top: unused bytes of the last beat are not zero");

  ap_axis_user_packet :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_LLR])
    o_axis_tvalid && axis_beat_r != 0 |-> o_axis_tuser == axis_user_r)
  else $error("orm_top: TUSER changed within a packet");

  // The units enter reset RESET_CLOCKS clocks after i_rst_n falls.
  ap_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n [* RESET_CLOCKS + 1] |=> !o_axis_tvalid && !o_pready && !o_pslverr && !o_irq)
  else $error("orm_top: output active in reset");

  // Register access
  ap_apb_ready :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_CSR]) i_psel && i_penable && $past(
      rst_n[RST_CSR]
  ) |-> o_pready)
  else $error("orm_top: APB access phase with PREADY low outside reset");

  ap_apb_error_phase :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_CSR])
    o_pslverr |-> i_psel && i_penable && o_pready)
  else $error("orm_top: PSLVERR outside the last clock of an access");

  ap_apb_unaligned :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_CSR])
    i_psel && i_penable && o_pready && i_paddr[1:0] != '0 |-> o_pslverr)
  else $error("orm_top: unaligned access completed without PSLVERR");

  // Once the chain counts as empty, no unit may send a beat on until the
  // framer sends a new one, or a commit taken then would reach a held beat.
  logic chain_drained_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n[RST_TOP]) begin
      chain_drained_r <= 1'b0;
    end else if (frm_valid || frm_sf_start || frm_sync_state != SYNC_HUNT) begin
      chain_drained_r <= 1'b0;
    end else if (chain_empty) begin
      chain_drained_r <= 1'b1;
    end
  end

  ap_chain_empty_drained :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_TOP])
    chain_drained_r |-> !(cfo_valid || meq_valid || cpr_valid || bcjr_valid))
  else $error("orm_top: a unit sent a beat after the chain counted as empty");
`endif

endmodule
