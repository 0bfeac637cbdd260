// =============================================================================
// orm_twin_pkg.sv : reach counts of the proved assertions
// =============================================================================

package orm_twin_pkg;

  // ===========================================================================
  // Assertions with a formal proof, one bit each in the +twins mask
  // ===========================================================================

  typedef enum int {
    TWIN_ENGINE_FREE,
    TWIN_DONE_ONE_HOT,
    TWIN_DONE_IDLE,
    TWIN_LEAVES_IN_ORDER,
    TWIN_LEAVES_ONCE,
    TWIN_CANDIDATE_SPREAD,
    TWIN_MODULO_EXACT,
    TWIN_RELEASE_IN_ORDER,
    TWIN_WRITE_FREE_BLOCK,
    TWIN_LEVEL_COUNT,
    TWIN_LOCK_NEEDS_MATCHES,
    TWIN_THIRD_MISS_DROPS,
    TWIN_PILOT_RUN_DROPS,
    TWIN_COMMIT_AT_BOUNDARY,
    TWIN_CFG_ONLY_ON_COMMIT,
    NUM_TWINS
  } orm_twin_e;

  localparam string TWIN_NAME[NUM_TWINS] = '{
      "ap_engine_free",
      "ap_done_one_hot",
      "ap_done_idle",
      "ap_leaves_in_order",
      "ap_leaves_once",
      "ap_candidate_spread",
      "ap_modulo_exact",
      "ap_release_in_order",
      "ap_write_free_block",
      "ap_level_count",
      "ap_lock_needs_matches",
      "ap_third_miss_drops",
      "ap_pilot_run_drops",
      "ap_commit_at_boundary",
      "ap_cfg_only_on_commit"
  };

  // ===========================================================================
  // Counts of every instance together, and the instances still running
  // ===========================================================================

  longint unsigned twin_hits[NUM_TWINS];
  int unsigned twin_instances;

endpackage
