// =============================================================================
// orm_twin_bind_csr.sv : reach counters of the commit's proved assertions
// =============================================================================

bind orm_csr orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_COMMIT_AT_BOUNDARY)
) u_twin_commit_at_boundary (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(commit_take)
);

// Counted where the shadow set differs from the committed one and no commit
// was taken, so a change of the committed set would be caught.
bind orm_csr orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_CFG_ONLY_ON_COMMIT)
) u_twin_cfg_only_on_commit (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(was_running_r && !commit_prev_r && (shadow_r != cfg_r))
);
