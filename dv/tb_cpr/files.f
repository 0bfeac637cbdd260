// =============================================================================
// files.f : orm_cpr testbench sources
// =============================================================================

-f rtl/cpr/orm_cpr.f
dv/macros/fakeregfile_128x64.v
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_cpr/tb_orm_cpr.sv
