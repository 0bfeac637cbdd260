// =============================================================================
// orm_tgt.f : target set sources
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
rtl/common/orm_recip.sv
rtl/tgt/orm_tgt.sv
