// =============================================================================
// files.f : orm_tgt testbench sources
// =============================================================================

-f rtl/tgt/orm_tgt.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_tgt/tb_orm_tgt.sv
