// =============================================================================
// orm_csr.sv : APB4 registers, shadow commit and interrupts
// =============================================================================

module orm_csr
  import orm_pkg::*;
  import orm_mon_pkg::*;
  import orm_csr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  orm_csr_addr_t                    i_paddr,
    input  orm_csr_data_t                    i_pwdata,
    input  logic            [APB_STRB_W-1:0] i_pstrb,
    input  logic            [           2:0] i_pprot,
    output orm_csr_data_t                    o_prdata,
    output logic                             o_pready,
    output logic                             o_pslverr,
    output orm_cfg_t                         o_cfg,
    output logic                             o_ctrl_enable,
    output logic                             o_retrain_req,
    output logic                             o_cnt_clear,
    output logic                             o_irq,
    output orm_mon_cfg_t                     o_mon_cfg,
    input  logic                             i_sf_start,
    input  logic                             i_chain_empty,
    input  logic            [   EPOCH_W-1:0] i_epoch,
    input  orm_sync_state_e                  i_sync_state,
    input  logic                             i_los,
    input  logic                             i_blank,
    input  logic                             i_acquired,
    input  logic                             i_retraining,
    input  logic            [          15:0] i_pwr_x,
    input  logic            [          15:0] i_pwr_y,
    input  orm_mon_event_t                   i_event,
    input  orm_mon_count_t                   i_count,
    input  orm_mon_snap_t                    i_snap,
    input  orm_mon_irq_t                     i_mon_irq
);

  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  orm_csr_reg_e                       sel;
  logic         [$clog2(NUM_DIM)-1:0] sel_dim;
  logic         [$clog2(NUM_CNT)-1:0] sel_cnt;

  always_comb begin
    sel     = REG_NONE;
    sel_dim = '0;
    sel_cnt = '0;
    unique case (i_paddr)
      ADDR_ID:          sel = REG_ID;
      ADDR_BUILD:       sel = REG_BUILD;
      ADDR_CTRL:        sel = REG_CTRL;
      ADDR_COMMIT:      sel = REG_COMMIT;
      ADDR_STATUS:      sel = REG_STATUS;
      ADDR_IRQ_STATUS:  sel = REG_IRQ_STATUS;
      ADDR_IRQ_MASK:    sel = REG_IRQ_MASK;
      ADDR_VERSION:     sel = REG_VERSION;
      ADDR_POWER:       sel = REG_POWER;
      ADDR_IN_CFG:      sel = REG_IN_CFG;
      ADDR_LOS_THR:     sel = REG_LOS_THR;
      ADDR_BLANK_THR:   sel = REG_BLANK_THR;
      ADDR_FRM_CFG:     sel = REG_FRM_CFG;
      ADDR_PRBS_TAPS:   sel = REG_PRBS_TAPS;
      ADDR_PRBS_SEED_X: sel = REG_PRBS_SEED_X;
      ADDR_PRBS_SEED_Y: sel = REG_PRBS_SEED_Y;
      ADDR_CFO_CFG:     sel = REG_CFO_CFG;
      ADDR_LMS_CFG:     sel = REG_LMS_CFG;
      ADDR_MSE_THR:     sel = REG_MSE_THR;
      ADDR_TRAIN_CFG:   sel = REG_TRAIN_CFG;
      ADDR_TRAIN_H01:   sel = REG_TRAIN_H01;
      ADDR_TRAIN_H2:    sel = REG_TRAIN_H2;
      ADDR_CPR_CFG:     sel = REG_CPR_CFG;
      ADDR_CPR_WEIGHT0: sel = REG_CPR_WEIGHT0;
      ADDR_CPR_WEIGHT1: sel = REG_CPR_WEIGHT1;
      ADDR_CPR_THR:     sel = REG_CPR_THR;
      ADDR_TGT_CFG:     sel = REG_TGT_CFG;
      ADDR_LLR_CFG:     sel = REG_LLR_CFG;
      ADDR_TRK_CFG:     sel = REG_TRK_CFG;
      ADDR_PCHK_CFG:    sel = REG_PCHK_CFG;
      ADDR_SNR_FLOOR:   sel = REG_SNR_FLOOR;
      ADDR_SF_SEQ:      sel = REG_SF_SEQ;
      ADDR_SF_SNR:      sel = REG_SF_SNR;
      default: begin
        for (int dim = 0; dim < NUM_DIM; dim++) begin
          if (i_paddr == ADDR_TGT_H01 + orm_csr_addr_t'(TGT_STRIDE * dim)) begin
            sel     = REG_TGT_H01;
            sel_dim = $bits(sel_dim)'(dim);
          end
          if (i_paddr == ADDR_TGT_H2 + orm_csr_addr_t'(TGT_STRIDE * dim)) begin
            sel     = REG_TGT_H2;
            sel_dim = $bits(sel_dim)'(dim);
          end
        end
        for (int index = 0; index < NUM_CNT; index++) begin
          if (i_paddr == ADDR_CNT + orm_csr_addr_t'(WORD_BYTES * index)) begin
            sel     = REG_CNT;
            sel_cnt = $bits(sel_cnt)'(index);
          end
          if (i_paddr == ADDR_SF_CNT + orm_csr_addr_t'(WORD_BYTES * index)) begin
            sel     = REG_SF_CNT;
            sel_cnt = $bits(sel_cnt)'(index);
          end
          if (i_paddr == ADDR_SF_THR + orm_csr_addr_t'(WORD_BYTES * index)) begin
            sel     = REG_SF_THR;
            sel_cnt = $bits(sel_cnt)'(index);
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Access phases
  // ===========================================================================

  logic          ready_r;
  logic          complete;
  logic          write;
  orm_csr_data_t strb_mask;

  assign complete = i_psel && i_penable && ready_r;
  assign write    = complete && i_pwrite;

  always_comb begin
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      strb_mask[8*lane+:8] = {8{i_pstrb[lane]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Live registers
  // ===========================================================================

  logic         enable_r;
  logic         pending_r;
  logic         retrain_r;
  orm_csr_irq_t irq_status_r;
  orm_csr_irq_t irq_mask_r;
  orm_csr_irq_t irq_status_nxt;
  orm_csr_irq_t irq_mask_nxt;
  orm_csr_irq_t irq_event;
  orm_csr_irq_t irq_clear;
  logic         irq_r;
  logic         ctrl_write;
  logic         commit_write;
  logic         commit_take;
  logic         chain_empty_r;

  assign ctrl_write   = write && (sel == REG_CTRL) && i_pstrb[0];
  assign commit_write = write && (sel == REG_COMMIT) && i_pstrb[0] && i_pwdata[COMMIT_REQUEST];
  assign commit_take  = pending_r && (i_sf_start || chain_empty_r);

  // The counter clear leaves a register, because the monitor's totals take
  // it in the same clock. It is decoded from the request before the access
  // phase, which by the protocol follows and completes on the next clock.
  logic clear_nxt;
  logic clear_r;

  assign clear_nxt = i_psel && !complete && i_pwrite && (sel == REG_CTRL) && i_pstrb[0]
                     && i_pwdata[CTRL_CLEAR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= clear_nxt;
    end
  end

  assign o_cnt_clear = clear_r;

  always_comb begin
    irq_event                                = '0;
    irq_event[IRQ_LOF]                       = i_event[EV_LOF];
    irq_event[IRQ_LOCK]                      = i_event[EV_RELOCK];
    irq_event[IRQ_LOS]                       = i_event[EV_LOS];
    irq_event[IRQ_BLANK]                     = i_event[EV_BLANK];
    irq_event[IRQ_DROP]                      = i_event[EV_DROP];
    irq_event[IRQ_RETRAIN]                   = i_event[EV_RETRAIN];
    irq_event[IRQ_SLIP]                      = i_event[EV_SLIP];
    irq_event[IRQ_ENG_DROP]                  = i_event[EV_ENG_DROP];
    irq_event[IRQ_COMMIT]                    = commit_take;
    irq_event[IRQ_ACQ_FAIL]                  = i_event[EV_ACQ_FAIL];
    irq_event[IRQ_DIVERGE]                   = i_event[EV_DIVERGE];
    irq_event[IRQ_TGT_FAIL]                  = i_event[EV_TGT_FAIL];
    irq_event[IRQ_MON+:$bits(orm_mon_irq_t)] = i_mon_irq;
  end

  always_comb begin
    irq_clear    = '0;
    irq_mask_nxt = irq_mask_r;
    if (write && sel == REG_IRQ_STATUS) begin
      irq_clear = IRQ_W'(i_pwdata & strb_mask);
    end
    if (write && sel == REG_IRQ_MASK) begin
      irq_mask_nxt = IRQ_W'((i_pwdata & strb_mask) | (APB_DATA_W'(irq_mask_r) & ~strb_mask));
    end
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b1;
      pending_r     <= 1'b0;
      retrain_r     <= 1'b0;
      irq_status_r  <= '0;
      irq_mask_r    <= '0;
      irq_r         <= 1'b0;
      chain_empty_r <= 1'b0;
    end else begin
      if (ctrl_write) begin
        enable_r <= i_pwdata[CTRL_ENABLE];
      end
      if (commit_write) begin
        pending_r <= 1'b1;
      end else if (commit_take) begin
        pending_r <= 1'b0;
      end
      retrain_r     <= ctrl_write && i_pwdata[CTRL_RETRAIN];
      irq_status_r  <= irq_status_nxt;
      irq_mask_r    <= irq_mask_nxt;
      irq_r         <= |(irq_status_nxt & irq_mask_nxt);
      chain_empty_r <= i_chain_empty;
    end
  end

  assign o_ctrl_enable = enable_r;
  assign o_retrain_req = retrain_r;
  assign o_irq         = irq_r;

  // ===========================================================================
  // Monitor thresholds and snapshot latch
  // ===========================================================================

  orm_mon_cfg_t                  mon_cfg_r;
  orm_mon_cfg_t                  mon_cfg_nxt;
  orm_mon_sf_cnt_t [NUM_CNT-1:0] snap_count_r;
  orm_mon_snr_t    [NUM_POL-1:0] snap_snr_r;
  orm_csr_data_t                 mon_word;
  logic                          snap_latch;

  orm_mon_cnt_t                  count_word;
  orm_mon_sf_cnt_t               snap_count_word;
  orm_mon_sf_cnt_t               sf_thr_word;

  // counter select, never past the last counter
  always_comb begin
    count_word      = '0;
    snap_count_word = '0;
    sf_thr_word     = '0;
    for (int index = 0; index < NUM_CNT; index++) begin
      if (sel_cnt == $bits(sel_cnt)'(index)) begin
        count_word      = i_count[index];
        snap_count_word = snap_count_r[index];
        sf_thr_word     = mon_cfg_r.thr[index];
      end
    end
  end

  // The latch loads with the read data, so both show one snapshot.
  assign snap_latch = i_psel && !complete && !i_pwrite && (sel == REG_SF_SEQ);

  always_comb begin
    mon_word    = '0;
    mon_cfg_nxt = mon_cfg_r;
    unique case (sel)
      REG_SNR_FLOOR: mon_word = {mon_cfg_r.snr_floor[POL_Y], mon_cfg_r.snr_floor[POL_X]};
      REG_SF_THR:    mon_word[SF_CNT_W-1:0] = sf_thr_word;
      default:       mon_word = '0;
    endcase
    if (write) begin
      mon_word = (i_pwdata & strb_mask) | (mon_word & ~strb_mask);
      unique case (sel)
        REG_SNR_FLOOR: begin
          mon_cfg_nxt.snr_floor[POL_X] = mon_word[SNR_W-1:0];
          mon_cfg_nxt.snr_floor[POL_Y] = mon_word[APB_DATA_W-1:SNR_W];
        end
        REG_SF_THR: begin
          for (int index = 0; index < NUM_CNT; index++) begin
            if (sel_cnt == $bits(sel_cnt)'(index)) begin
              mon_cfg_nxt.thr[index] = mon_word[SF_CNT_W-1:0];
            end
          end
        end
        default: mon_cfg_nxt = mon_cfg_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_cfg_r    <= MON_CFG_RESET;
      snap_count_r <= '0;
      snap_snr_r   <= '0;
    end else begin
      mon_cfg_r <= mon_cfg_nxt;
      if (snap_latch) begin
        snap_count_r <= i_snap.count;
        snap_snr_r   <= i_snap.snr;
      end
    end
  end

  assign o_mon_cfg = mon_cfg_r;

  // ===========================================================================
  // Shadow and committed sets
  // ===========================================================================

  orm_cfg_t      shadow_r;
  orm_cfg_t      shadow_nxt;
  orm_cfg_t      cfg_r;
  orm_csr_data_t shadow_word;

  always_comb begin
    shadow_word = read_shadow(sel, sel_dim, shadow_r);
    shadow_nxt  = shadow_r;
    if (write) begin
      shadow_nxt =
          write_shadow(sel, sel_dim, shadow_r, (i_pwdata & strb_mask) | (shadow_word & ~strb_mask));
    end
  end

  // The commit copies shadow_r, so a shadow write on the commit clock waits
  // for the next commit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_RESET;
      cfg_r    <= CFG_RESET;
    end else begin
      shadow_r <= shadow_nxt;
      if (commit_take) begin
        cfg_r <= shadow_r;
      end
    end
  end

  assign o_cfg = cfg_r;

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  orm_csr_data_t rd_word;
  orm_csr_data_t prdata_r;
  logic          pslverr_r;

  always_comb begin
    rd_word = '0;
    unique case (sel)
      REG_ID:         rd_word = BLOCK_ID;
      REG_BUILD:      rd_word = {16'd0, 8'(ENGINES_PER_DIM), 8'(SYM_PER_CLK)};
      REG_CTRL:       rd_word[CTRL_ENABLE] = enable_r;
      REG_COMMIT: begin
        rd_word[COMMIT_REQUEST]        = pending_r;
        rd_word[COMMIT_EPOCH+:EPOCH_W] = i_epoch;
      end
      REG_STATUS:     rd_word = {26'd0, i_retraining, i_acquired, i_blank, i_los, i_sync_state};
      REG_IRQ_STATUS: rd_word = APB_DATA_W'(irq_status_r);
      REG_IRQ_MASK:   rd_word = APB_DATA_W'(irq_mask_r);
      REG_VERSION:    rd_word = {16'd0, 8'(VERSION_MAJOR), 8'(VERSION_MINOR)};
      REG_POWER:      rd_word = {i_pwr_y, i_pwr_x};
      REG_SNR_FLOOR:  rd_word = {mon_cfg_r.snr_floor[POL_Y], mon_cfg_r.snr_floor[POL_X]};
      REG_CNT:        rd_word = count_word;
      REG_SF_CNT:     rd_word[SF_CNT_W-1:0] = snap_count_word;
      REG_SF_SEQ: begin
        rd_word[SEQ_W-1:0]                 = i_snap.seq;
        rd_word[SF_SEQ_SNR_VALID+:NUM_POL] = i_snap.snr_valid;
      end
      REG_SF_SNR:     rd_word = {snap_snr_r[POL_Y], snap_snr_r[POL_X]};
      REG_SF_THR:     rd_word[SF_CNT_W-1:0] = sf_thr_word;
      default:        rd_word = shadow_word;
    endcase
  end

  // Response registers load while an access waits for its access phase, so
  // they hold the register value of the clock before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else if (i_psel && !complete) begin
      prdata_r  <= i_pwrite ? '0 : rd_word;
      pslverr_r <= (sel == REG_NONE);
    end else begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pready  = ready_r;
  assign o_pslverr = pslverr_r;

  // ===========================================================================
  // Shadow field access
  // ===========================================================================

  function automatic orm_csr_data_t read_shadow(
      input orm_csr_reg_e reg_sel, input logic [$clog2(NUM_DIM)-1:0] dim, input orm_cfg_t cfg);
    orm_csr_data_t word;
    word = '0;
    unique case (reg_sel)
      REG_IN_CFG: begin
        word[3:0]  = cfg.pwr_window_log2;
        word[15:8] = cfg.blank_run;
      end
      REG_LOS_THR:     word = {cfg.los_hyst, cfg.los_thr};
      REG_BLANK_THR:   word[15:0] = cfg.blank_thr;
      REG_FRM_CFG: begin
        word[7:0]   = cfg.corr_thr;
        word[12:8]  = cfg.prbs_len;
        word[23:16] = cfg.lof_pilot_run;
      end
      REG_PRBS_TAPS:   word[30:0] = cfg.prbs_taps;
      REG_PRBS_SEED_X: word[30:0] = cfg.prbs_seed_x;
      REG_PRBS_SEED_Y: word[30:0] = cfg.prbs_seed_y;
      REG_CFO_CFG:     word[15:0] = {cfg.cfo_ki, cfg.cfo_kp};
      REG_LMS_CFG: begin
        word[3:0]   = cfg.mu_acq_log2;
        word[7:4]   = cfg.mu_trk_log2;
        word[11:8]  = cfg.leak_log2;
        word[15:12] = cfg.acq_max_pass;
        word[23:16] = cfg.div_run;
      end
      REG_MSE_THR:     word = {cfg.div_mse_thr, cfg.acq_mse_thr};
      REG_TRAIN_CFG:   word[0] = cfg.train_three_tap;
      REG_TRAIN_H01: begin
        word[9:0]   = cfg.train_h[0];
        word[25:16] = cfg.train_h[1];
      end
      REG_TRAIN_H2:    word[9:0] = cfg.train_h[2];
      REG_CPR_CFG: begin
        word[2:0]   = cfg.cpr_span;
        word[29:16] = cfg.cpr_outlier_thr;
      end
      REG_CPR_WEIGHT0: word = cfg.cpr_weight[3:0];
      REG_CPR_WEIGHT1: word[7:0] = cfg.cpr_weight[4];
      REG_CPR_THR:     word = {cfg.pilot_err_thr, cfg.cpr_energy_thr};
      REG_TGT_CFG: begin
        word[0]    = cfg.tgt_ls_mode;
        word[1]    = cfg.tgt_three_tap;
        word[15:8] = cfg.bm_gain;
      end
      REG_TGT_H01: begin
        word[9:0]   = cfg.tgt_h[dim][0];
        word[25:16] = cfg.tgt_h[dim][1];
      end
      REG_TGT_H2: begin
        word[9:0]   = cfg.tgt_h[dim][2];
        word[31:16] = cfg.tgt_nvar[dim];
      end
      REG_LLR_CFG:     word[7:0] = cfg.llr_scale;
      REG_TRK_CFG: begin
        word[0]   = cfg.dd_en;
        word[7:4] = cfg.mu_dd_log2;
      end
      REG_PCHK_CFG: begin
        word[13:0]  = cfg.pilot_phase_thr;
        word[23:16] = cfg.cpr_mid_weight;
      end
      default:         word = '0;
    endcase
    return word;
  endfunction

  function automatic orm_cfg_t write_shadow(input orm_csr_reg_e reg_sel,
                                            input logic [$clog2(NUM_DIM)-1:0] dim,
                                            input orm_cfg_t cfg, input orm_csr_data_t word);
    orm_cfg_t next;
    next = cfg;
    unique case (reg_sel)
      REG_IN_CFG: begin
        next.pwr_window_log2 = word[3:0];
        next.blank_run       = word[15:8];
      end
      REG_LOS_THR: begin
        next.los_thr  = word[15:0];
        next.los_hyst = word[31:16];
      end
      REG_BLANK_THR:   next.blank_thr = word[15:0];
      REG_FRM_CFG: begin
        next.corr_thr      = word[7:0];
        next.prbs_len      = word[12:8];
        next.lof_pilot_run = word[23:16];
      end
      REG_PRBS_TAPS:   next.prbs_taps = word[30:0];
      REG_PRBS_SEED_X: next.prbs_seed_x = word[30:0];
      REG_PRBS_SEED_Y: next.prbs_seed_y = word[30:0];
      REG_CFO_CFG: begin
        next.cfo_kp = word[7:0];
        next.cfo_ki = word[15:8];
      end
      REG_LMS_CFG: begin
        next.mu_acq_log2  = word[3:0];
        next.mu_trk_log2  = word[7:4];
        next.leak_log2    = word[11:8];
        next.acq_max_pass = word[15:12];
        next.div_run      = word[23:16];
      end
      REG_MSE_THR: begin
        next.acq_mse_thr = word[15:0];
        next.div_mse_thr = word[31:16];
      end
      REG_TRAIN_CFG:   next.train_three_tap = word[0];
      REG_TRAIN_H01: begin
        next.train_h[0] = word[9:0];
        next.train_h[1] = word[25:16];
      end
      REG_TRAIN_H2:    next.train_h[2] = word[9:0];
      REG_CPR_CFG: begin
        next.cpr_span        = word[2:0];
        next.cpr_outlier_thr = word[29:16];
      end
      REG_CPR_WEIGHT0: next.cpr_weight[3:0] = word;
      REG_CPR_WEIGHT1: next.cpr_weight[4] = word[7:0];
      REG_CPR_THR: begin
        next.cpr_energy_thr = word[15:0];
        next.pilot_err_thr  = word[31:16];
      end
      REG_TGT_CFG: begin
        next.tgt_ls_mode   = word[0];
        next.tgt_three_tap = word[1];
        next.bm_gain       = word[15:8];
      end
      REG_TGT_H01: begin
        next.tgt_h[dim][0] = word[9:0];
        next.tgt_h[dim][1] = word[25:16];
      end
      REG_TGT_H2: begin
        next.tgt_h[dim][2] = word[9:0];
        next.tgt_nvar[dim] = word[31:16];
      end
      REG_LLR_CFG:     next.llr_scale = word[7:0];
      REG_TRK_CFG: begin
        next.dd_en      = word[0];
        next.mu_dd_log2 = word[7:4];
      end
      REG_PCHK_CFG: begin
        next.pilot_phase_thr = word[13:0];
        next.cpr_mid_weight  = word[23:16];
      end
      default:         next = cfg;
    endcase
    return next;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic     was_running_r;
  logic     commit_prev_r;
  orm_cfg_t cfg_prev_r;

  always_ff @(posedge i_clk) begin
    was_running_r <= i_rst_n;
    commit_prev_r <= commit_take;
    cfg_prev_r    <= cfg_r;
  end

  // Both are proved formally as well, so each stays one expression.
  ap_commit_at_boundary :
  assert property (@(posedge i_clk) !i_rst_n || !(commit_take && !(i_sf_start || chain_empty_r)))
  else $error("orm_csr: commit taken away from a superframe start or empty chain");

  ap_cfg_only_on_commit :
  assert property (@(posedge i_clk)
    !i_rst_n || !was_running_r || commit_prev_r || (cfg_r == cfg_prev_r))
  else $error("orm_csr: committed set changed without a commit");

`ifdef FORMAL
  // Proofs start in reset, because the flops have no initial value.
  logic formal_first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    formal_first_r <= 1'b0;
  end

  always_comb begin
    if (formal_first_r) begin
      assume (!i_rst_n);
    end
  end
`else
  ap_sf_start_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sf_start |-> !i_chain_empty)
  else $error("orm_csr: chain reported empty at a superframe start");

  ap_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready && !o_pslverr && !o_irq)
  else $error("orm_csr: response or interrupt after a reset clock");

  ap_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !complete |=> i_psel && $stable(
      {i_paddr, i_pwrite, i_pwdata, i_pstrb}
  ))
  else $error("orm_csr: APB request changed before the access completed");

  ap_apb_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_penable)
  else $error("orm_csr: APB setup phase not followed by the access phase");

  ap_clear_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cnt_clear == (ctrl_write && i_pwdata[CTRL_CLEAR]))
  else $error("orm_csr: counter clear apart from the write of CTRL.clear");

  ap_snapshot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !snap_latch |=> $stable(
      {snap_count_r, snap_snr_r}
  ))
  else $error("orm_csr: snapshot buffer changed without an SF_SEQ read");

  ap_monitor_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mon_irq.snap |=> irq_status_r[IRQ_MON])
  else $error("orm_csr: snapshot cause not recorded");
`endif
`endif

endmodule
