// =============================================================================
// files.f : sources of the epoch reset testbench
// =============================================================================

-f rtl/orm_full.f
-y dv/macros
+libext+.v
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_epoch/tb_orm_top_epoch.sv
