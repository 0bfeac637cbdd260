// =============================================================================
// orm_csr_pkg.sv : register map, interrupt causes and reset values
// =============================================================================

package orm_csr_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // APB
  // ===========================================================================

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  typedef logic [APB_ADDR_W-1:0] orm_csr_addr_t;
  typedef logic [APB_DATA_W-1:0] orm_csr_data_t;

  // ===========================================================================
  // Register offsets
  // ===========================================================================

  localparam orm_csr_addr_t ADDR_ID = 12'h000;
  localparam orm_csr_addr_t ADDR_BUILD = 12'h004;
  localparam orm_csr_addr_t ADDR_CTRL = 12'h008;
  localparam orm_csr_addr_t ADDR_COMMIT = 12'h00C;
  localparam orm_csr_addr_t ADDR_STATUS = 12'h010;
  localparam orm_csr_addr_t ADDR_IRQ_STATUS = 12'h014;
  localparam orm_csr_addr_t ADDR_IRQ_MASK = 12'h018;
  localparam orm_csr_addr_t ADDR_VERSION = 12'h01C;
  localparam orm_csr_addr_t ADDR_POWER = 12'h020;
  localparam orm_csr_addr_t ADDR_IN_CFG = 12'h040;
  localparam orm_csr_addr_t ADDR_LOS_THR = 12'h044;
  localparam orm_csr_addr_t ADDR_BLANK_THR = 12'h048;
  localparam orm_csr_addr_t ADDR_FRM_CFG = 12'h04C;
  localparam orm_csr_addr_t ADDR_PRBS_TAPS = 12'h050;
  localparam orm_csr_addr_t ADDR_PRBS_SEED_X = 12'h054;
  localparam orm_csr_addr_t ADDR_PRBS_SEED_Y = 12'h058;
  localparam orm_csr_addr_t ADDR_CFO_CFG = 12'h05C;
  localparam orm_csr_addr_t ADDR_LMS_CFG = 12'h060;
  localparam orm_csr_addr_t ADDR_MSE_THR = 12'h064;
  localparam orm_csr_addr_t ADDR_TRAIN_CFG = 12'h068;
  localparam orm_csr_addr_t ADDR_TRAIN_H01 = 12'h06C;
  localparam orm_csr_addr_t ADDR_TRAIN_H2 = 12'h070;
  localparam orm_csr_addr_t ADDR_CPR_CFG = 12'h074;
  localparam orm_csr_addr_t ADDR_CPR_WEIGHT0 = 12'h078;
  localparam orm_csr_addr_t ADDR_CPR_WEIGHT1 = 12'h07C;
  localparam orm_csr_addr_t ADDR_CPR_THR = 12'h080;
  localparam orm_csr_addr_t ADDR_TGT_CFG = 12'h084;
  localparam orm_csr_addr_t ADDR_TGT_H01 = 12'h088;  // dimension d at + TGT_STRIDE d
  localparam orm_csr_addr_t ADDR_TGT_H2 = 12'h08C;
  localparam orm_csr_addr_t ADDR_LLR_CFG = 12'h0A8;
  localparam orm_csr_addr_t ADDR_TRK_CFG = 12'h0AC;
  localparam orm_csr_addr_t ADDR_PCHK_CFG = 12'h0B0;
  localparam orm_csr_addr_t ADDR_SNR_FLOOR = 12'h0C0;
  localparam orm_csr_addr_t ADDR_CNT = 12'h100;  // counter k at + 4 k
  localparam orm_csr_addr_t ADDR_SF_CNT = 12'h140;  // counter k at + 4 k
  localparam orm_csr_addr_t ADDR_SF_SEQ = 12'h180;
  localparam orm_csr_addr_t ADDR_SF_SNR = 12'h184;
  localparam orm_csr_addr_t ADDR_SF_THR = 12'h1C0;  // counter k at + 4 k

  localparam int TGT_STRIDE = 8;
  localparam int WORD_BYTES = 4;

  // ===========================================================================
  // Register decode
  // ===========================================================================

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_CTRL,
    REG_COMMIT,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_MASK,
    REG_VERSION,
    REG_POWER,
    REG_IN_CFG,
    REG_LOS_THR,
    REG_BLANK_THR,
    REG_FRM_CFG,
    REG_PRBS_TAPS,
    REG_PRBS_SEED_X,
    REG_PRBS_SEED_Y,
    REG_CFO_CFG,
    REG_LMS_CFG,
    REG_MSE_THR,
    REG_TRAIN_CFG,
    REG_TRAIN_H01,
    REG_TRAIN_H2,
    REG_CPR_CFG,
    REG_CPR_WEIGHT0,
    REG_CPR_WEIGHT1,
    REG_CPR_THR,
    REG_TGT_CFG,
    REG_TGT_H01,
    REG_TGT_H2,
    REG_LLR_CFG,
    REG_TRK_CFG,
    REG_PCHK_CFG,
    REG_SNR_FLOOR,
    REG_CNT,
    REG_SF_CNT,
    REG_SF_SEQ,
    REG_SF_SNR,
    REG_SF_THR
  } orm_csr_reg_e;

  // ===========================================================================
  // Fixed values and fields
  // ===========================================================================

  localparam orm_csr_data_t BLOCK_ID = 32'h4F52_4D01;
  localparam int VERSION_MAJOR = 1;
  localparam int VERSION_MINOR = 1;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_RETRAIN = 1;
  localparam int CTRL_CLEAR = 2;
  localparam int COMMIT_REQUEST = 0;
  localparam int COMMIT_EPOCH = 4;
  localparam int SF_SEQ_SNR_VALID = 16;

  // ===========================================================================
  // Interrupt causes
  // ===========================================================================

  localparam int IRQ_LOF = 0;
  localparam int IRQ_LOCK = 1;
  localparam int IRQ_LOS = 2;
  localparam int IRQ_BLANK = 3;
  localparam int IRQ_DROP = 4;
  localparam int IRQ_RETRAIN = 5;
  localparam int IRQ_SLIP = 6;
  localparam int IRQ_ENG_DROP = 7;
  localparam int IRQ_COMMIT = 8;
  localparam int IRQ_ACQ_FAIL = 9;
  localparam int IRQ_DIVERGE = 10;
  localparam int IRQ_TGT_FAIL = 11;
  localparam int IRQ_MON = 12;  // orm_mon_irq_t from here
  localparam int IRQ_W = 30;

  typedef logic [IRQ_W-1:0] orm_csr_irq_t;

  // ===========================================================================
  // Reset values of the shadow and committed sets
  // ===========================================================================

  localparam logic [TGT_TAPS-1:0][TGT_W-1:0] TAPS_RESET = {10'h3D8, 10'd72, 10'd128};

  localparam orm_cfg_t CFG_RESET = '{
      pwr_window_log2 : 4'd6,
      los_thr         : 16'h0100,
      los_hyst        : 16'h0100,
      blank_thr       : 16'h0080,
      blank_run       : 8'd16,
      corr_thr        : 8'h40,
      prbs_len        : 5'd15,
      prbs_taps       : 31'h0000_6000,
      prbs_seed_x     : 31'h0000_2A5B,
      prbs_seed_y     : 31'h0000_1C3D,
      lof_pilot_run   : 8'd16,
      cfo_kp          : 8'h40,
      cfo_ki          : 8'hC0,
      mu_acq_log2     : 4'd8,
      mu_trk_log2     : 4'd9,
      leak_log2       : 4'd15,
      acq_max_pass    : 4'd15,
      acq_mse_thr     : 16'h0C00,
      div_mse_thr     : 16'h0800,
      div_run         : 8'd32,
      dd_en           : 1'b1,
      mu_dd_log2      : 4'd10,
      train_three_tap : 1'b1,
      train_h         : TAPS_RESET,
      cpr_span        : 3'd2,
      cpr_weight      : {8'd0, 8'd0, 8'd8, 8'd41, 8'd255},
      cpr_outlier_thr : 14'h1000,
      cpr_energy_thr  : 16'h0100,
      pilot_err_thr   : 16'h1000,
      cpr_mid_weight  : 8'd5,
      pilot_phase_thr : 14'h1555,
      tgt_ls_mode     : 1'b1,
      tgt_three_tap   : 1'b1,
      tgt_h           : {NUM_DIM{TAPS_RESET}},
      tgt_nvar        : {NUM_DIM{16'h0400}},
      bm_gain         : 8'd16,
      llr_scale       : 8'h40
  };

endpackage
