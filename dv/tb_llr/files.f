// =============================================================================
// files.f : orm_llr testbench sources
// =============================================================================

-f rtl/llr/orm_llr.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_llr/tb_orm_llr.sv
