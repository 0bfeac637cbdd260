// =============================================================================
// files.f : orm_tap testbench sources
// =============================================================================

-f rtl/tap/orm_tap.f
-f rtl/tap/orm_tap_macros.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_tap/tb_orm_tap.sv
