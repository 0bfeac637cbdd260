// =============================================================================
// twins_pp_queue.f : reach counters of the queue assertions
// =============================================================================

dv/tb_twins/orm_twin_pkg.sv
dv/tb_twins/orm_twin_cover.sv
dv/tb_twins/orm_twin_bind_pp_queue.sv
