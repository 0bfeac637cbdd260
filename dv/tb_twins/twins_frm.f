// =============================================================================
// twins_frm.f : reach counters of the sync assertions
// =============================================================================

dv/tb_twins/orm_twin_pkg.sv
dv/tb_twins/orm_twin_cover.sv
dv/tb_twins/orm_twin_bind_frm.sv
