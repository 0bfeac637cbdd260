// =============================================================================
// files.f : orm_cfo testbench sources
// =============================================================================

-f rtl/cfo/orm_cfo.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_cfo/tb_orm_cfo.sv
