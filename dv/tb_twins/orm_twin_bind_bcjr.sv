// =============================================================================
// orm_twin_bind_bcjr.sv : reach counters of the detector's proved assertions
// =============================================================================

bind orm_bcjr_dispatch orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_ENGINE_FREE)
) u_twin_engine_free (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(seg_first)
);

bind orm_bcjr_collect orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_DONE_ONE_HOT)
) u_twin_done_one_hot (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(|i_done)
);

bind orm_bcjr_collect orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_DONE_IDLE)
) u_twin_done_idle (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(|i_done)
);

bind orm_bcjr orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_LEAVES_IN_ORDER)
) u_twin_leaves_in_order (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(seg_last)
);

bind orm_bcjr orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_LEAVES_ONCE)
) u_twin_leaves_once (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(out_first)
);

bind orm_bcjr_rec orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_CANDIDATE_SPREAD)
) u_twin_candidate_spread (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(step_active)
);

bind orm_bcjr_rec orm_twin_cover #(
    .TWIN(orm_twin_pkg::TWIN_MODULO_EXACT)
) u_twin_modulo_exact (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_reached(step_active)
);
