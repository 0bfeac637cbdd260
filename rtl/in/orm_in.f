// =============================================================================
// orm_in.f : input unit sources
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
rtl/in/orm_in_pkg.sv
rtl/in/orm_in.sv
