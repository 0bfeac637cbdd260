// =============================================================================
// files.f : orm_tgt testbench sources
// =============================================================================

-f rtl/tgt/orm_tgt.f
dv/tb_tgt/tb_orm_tgt.sv
