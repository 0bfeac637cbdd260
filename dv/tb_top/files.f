// =============================================================================
// files.f : top-level testbench sources
// =============================================================================

-f rtl/orm_full.f
-y dv/macros
+libext+.v
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_top/tb_orm_top.sv
