// =============================================================================
// orm_twin_bind_pp_queue.sv : reach counters of the queue's proved assertions
// =============================================================================

bind orm_pp_queue orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_RELEASE_IN_ORDER)
) u_twin_release_in_order (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(release_fire)
);

bind orm_pp_queue orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_WRITE_FREE_BLOCK)
) u_twin_write_free_block (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(wr_fire)
);

// The level is an invariant, so it counts where it holds a block.
bind orm_pp_queue orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_LEVEL_COUNT)
) u_twin_level_count (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(level_r != '0)
);
