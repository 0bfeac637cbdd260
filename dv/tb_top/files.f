// =============================================================================
// files.f : top-level testbench sources
// =============================================================================

-f rtl/orm_full.f
-y dv/macros
+libext+.v
dv/tb_top/tb_orm_top.sv
