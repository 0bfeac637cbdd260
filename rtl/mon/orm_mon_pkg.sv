// =============================================================================
// orm_mon_pkg.sv : event vector and counter formats
// =============================================================================

package orm_mon_pkg;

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
  localparam int NUM_EVENTS = 11;

  typedef logic [NUM_EVENTS-1:0] orm_mon_event_t;

  // ===========================================================================
  // Counters
  // ===========================================================================

  localparam int CNT_W = 32;

  typedef logic [CNT_W-1:0] orm_mon_cnt_t;
  typedef orm_mon_cnt_t [NUM_EVENTS-1:0] orm_mon_count_t;

endpackage
