// =============================================================================
// orm_twin_bind_frm.sv : reach counters of the sync's proved assertions
// =============================================================================

bind orm_frm_sync orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_LOCK_NEEDS_MATCHES)
) u_twin_lock_needs_matches (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(lock_entered)
);

bind orm_frm_sync orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_THIRD_MISS_DROPS)
) u_twin_third_miss_drops (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(check && !matched && state_r == SYNC_FLYWHEEL && miss_r == MISS_W'(MISS_LOF))
);

bind orm_frm_sync orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_PILOT_RUN_DROPS)
) u_twin_pilot_run_drops (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(pilot_lof)
);
