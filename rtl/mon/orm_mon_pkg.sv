// =============================================================================
// orm_mon_pkg.sv : events, counters, snapshot and SNR formats
// =============================================================================

package orm_mon_pkg;

  import orm_pkg::*;

  // ===========================================================================
  // Events, one bit each, in counter order
  // ===========================================================================

  localparam int EV_RELOCK = 0;
  localparam int EV_LOF = 1;
  localparam int EV_MISSED = 2;
  localparam int EV_DROP = 3;
  localparam int EV_LOS = 4;
  localparam int EV_BLANK = 5;
  localparam int EV_RETRAIN = 6;
  localparam int EV_ACQ_FAIL = 7;
  localparam int EV_SLIP = 8;
  localparam int EV_ENG_DROP = 9;
  localparam int EV_PILOT_FAIL = 10;
  localparam int EV_DIVERGE = 11;
  localparam int EV_TGT_FAIL = 12;
  localparam int NUM_EVENTS = 13;

  typedef logic [NUM_EVENTS-1:0] orm_mon_event_t;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // counter 13 adds pilot symbols in error and has no event bit
  localparam int CNT_PILOT_ERR = NUM_EVENTS;
  localparam int NUM_CNT = NUM_EVENTS + 1;

  localparam int CNT_W = 32;
  localparam int SF_CNT_W = 16;
  localparam int PILOT_ERR_W = 3;
  localparam int SEQ_W = 16;

  typedef logic [CNT_W-1:0] orm_mon_cnt_t;
  typedef orm_mon_cnt_t [NUM_CNT-1:0] orm_mon_count_t;
  typedef logic [SF_CNT_W-1:0] orm_mon_sf_cnt_t;

  // ===========================================================================
  // Energies and SNR
  // ===========================================================================

  localparam int NRG_W = 36;
  localparam int NRG_SUM_W = 40;
  localparam int LEAD_W = $clog2(NRG_SUM_W);
  localparam int MANT_W = 6;
  localparam int LOG_FRAC = 8;
  localparam int LOG_W = LEAD_W + LOG_FRAC;
  localparam int DIFF_W = LOG_W + 1;
  localparam int SNR_W = 16;
  localparam int SNR_FRAC = 4;
  localparam int DB_SCALE = 12330;  // 10 log10(2) 2^12
  localparam int DB_SCALE_W = 14;
  localparam int DB_SHIFT = 16;
  localparam int SNAP_LAT = 3;

  // clocks without a report that close an open superframe
  localparam int SF_IDLE = 4096;
  localparam int IDLE_W = $clog2(SF_IDLE);

  typedef logic [NRG_W-1:0] orm_mon_nrg_t;
  typedef logic [NRG_SUM_W-1:0] orm_mon_nrg_sum_t;
  typedef logic [LOG_W-1:0] orm_mon_log_t;
  typedef logic signed [SNR_W-1:0] orm_mon_snr_t;

  localparam orm_mon_snr_t SNR_MAX = 16'sh7FFF;
  localparam orm_mon_snr_t SNR_FLOOR_RESET = 16'sh8000;
  localparam orm_mon_sf_cnt_t SF_THR_RESET = 16'hFFFF;

  // ===========================================================================
  // Registers shared with orm_csr
  // ===========================================================================

  typedef struct packed {
    orm_mon_snr_t [NUM_POL-1:0]    snr_floor;
    orm_mon_sf_cnt_t [NUM_CNT-1:0] thr;
  } orm_mon_cfg_t;

  typedef struct packed {
    logic [SEQ_W-1:0]              seq;
    logic [NUM_POL-1:0]            snr_valid;
    orm_mon_snr_t [NUM_POL-1:0]    snr;
    orm_mon_sf_cnt_t [NUM_CNT-1:0] count;
  } orm_mon_snap_t;

  // interrupt causes of a snapshot, IRQ_STATUS bits 12 to 29
  typedef struct packed {
    logic [NUM_CNT-1:0] thr;
    logic               spare;
    logic [NUM_POL-1:0] snr_low;
    logic               snap;
  } orm_mon_irq_t;

  localparam orm_mon_cfg_t MON_CFG_RESET = '{
      snr_floor : {NUM_POL{SNR_FLOOR_RESET}},
      thr       : {NUM_CNT{SF_THR_RESET}}
  };

  // ===========================================================================
  // Base-2 logarithm
  // ===========================================================================

  // round(256 log2(1 + m / 64))
  localparam logic [63:0][LOG_FRAC-1:0] LOG_TABLE = {
    8'd253,
    8'd250,
    8'd247,
    8'd244,
    8'd241,
    8'd238,
    8'd235,
    8'd232,
    8'd229,
    8'd226,
    8'd223,
    8'd220,
    8'd216,
    8'd213,
    8'd210,
    8'd207,
    8'd203,
    8'd200,
    8'd197,
    8'd193,
    8'd190,
    8'd186,
    8'd183,
    8'd179,
    8'd176,
    8'd172,
    8'd169,
    8'd165,
    8'd161,
    8'd157,
    8'd154,
    8'd150,
    8'd146,
    8'd142,
    8'd138,
    8'd134,
    8'd130,
    8'd126,
    8'd122,
    8'd118,
    8'd113,
    8'd109,
    8'd105,
    8'd100,
    8'd96,
    8'd92,
    8'd87,
    8'd82,
    8'd78,
    8'd73,
    8'd68,
    8'd63,
    8'd59,
    8'd54,
    8'd49,
    8'd44,
    8'd38,
    8'd33,
    8'd28,
    8'd22,
    8'd17,
    8'd11,
    8'd6,
    8'd0
  };

  // Leading one and the six bits below it; zero gives zero
  function automatic orm_mon_log_t orm_mon_log2(input orm_mon_nrg_sum_t value);
    logic [LEAD_W-1:0] lead;
    logic [MANT_W-1:0] mant;
    lead = '0;
    for (int index = 0; index < NRG_SUM_W; index++) begin
      if (value[index]) begin
        lead = LEAD_W'(index);
      end
    end
    mant = MANT_W'({value, MANT_W'(0)} >> lead);
    return {lead, LOG_TABLE[mant]};
  endfunction

endpackage
