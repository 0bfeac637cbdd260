// =============================================================================
// files.f : register unit testbench sources
// =============================================================================

-f rtl/csr/orm_csr.f
rtl/mon/orm_mon.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_csr/tb_orm_csr.sv
