// =============================================================================
// files.f : register and monitor testbench sources
// =============================================================================

-f rtl/csr/orm_csr.f
rtl/mon/orm_mon_snr.sv
rtl/mon/orm_mon_thr.sv
rtl/mon/orm_mon.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_csr/tb_orm_csr.sv
