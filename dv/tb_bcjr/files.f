// =============================================================================
// files.f : orm_bcjr testbench sources
// =============================================================================

-f rtl/bcjr/orm_bcjr.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_bcjr/tb_orm_bcjr.sv
