// =============================================================================
// orm_csr.f : register unit sources in dependency order
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
rtl/mon/orm_mon_pkg.sv
rtl/csr/orm_csr_pkg.sv
rtl/csr/orm_csr.sv
