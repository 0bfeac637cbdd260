// =============================================================================
// files.f : orm_meq testbench sources
// =============================================================================

-f rtl/meq/orm_meq.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_meq/tb_orm_meq.sv
