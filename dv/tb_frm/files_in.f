// =============================================================================
// files_in.f : orm_in and orm_frm testbench sources
// =============================================================================

-f rtl/in/orm_in.f

// The framer's sources are listed one by one, because its file list starts
// with orm_pkg as the input unit's does, and Verilator refuses a package
// declared twice.
rtl/frm/orm_frm_pkg.sv
rtl/frm/orm_frm_corr.sv
rtl/frm/orm_frm_align.sv
rtl/frm/orm_frm_prbs.sv
rtl/frm/orm_frm_pchk.sv
rtl/frm/orm_frm_sync.sv
rtl/frm/orm_frm.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_frm/tb_orm_frm.sv
