// =============================================================================
// orm_tgt.f : target set sources
// =============================================================================

+incdir+rtl/pkg
+incdir+rtl/cfo
rtl/pkg/orm_pkg.sv
rtl/common/orm_recip.sv
rtl/cfo/orm_cfo_pkg.sv
rtl/tap/orm_tap_pkg.sv
rtl/tgt/orm_tgt_pkg.sv
rtl/tgt/orm_tgt_acc.sv
rtl/tgt/orm_tgt_solve.sv
rtl/tgt/orm_tgt.sv
