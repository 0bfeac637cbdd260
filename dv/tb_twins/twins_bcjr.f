// =============================================================================
// twins_bcjr.f : reach counters of the detector assertions
// =============================================================================

dv/tb_twins/orm_twin_pkg.sv
dv/tb_twins/orm_twin_cover.sv
dv/tb_twins/orm_twin_bind_bcjr.sv
