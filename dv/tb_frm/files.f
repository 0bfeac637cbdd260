// =============================================================================
// files.f : orm_frm testbench sources
// =============================================================================

-f rtl/frm/orm_frm.f
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_frm/tb_orm_frm.sv
