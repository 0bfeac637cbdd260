// =============================================================================
// files.f : orm_cfo testbench sources
// =============================================================================

-f rtl/cfo/orm_cfo.f
dv/tb_cfo/tb_orm_cfo.sv
