// =============================================================================
// files.f : orm_in testbench sources
// =============================================================================

-f rtl/in/orm_in.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_in/tb_orm_in.sv
