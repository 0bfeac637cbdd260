// =============================================================================
// twins_csr.f : reach counters of the commit assertions
// =============================================================================

dv/tb_twins/orm_twin_pkg.sv
dv/tb_twins/orm_twin_cover.sv
dv/tb_twins/orm_twin_bind_csr.sv
