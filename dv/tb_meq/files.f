// =============================================================================
// files.f : orm_meq testbench sources
// =============================================================================

-f rtl/meq/orm_meq.f
dv/tb_meq/tb_orm_meq.sv
