// =============================================================================
// orm_mon.f : monitor sources in dependency order
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
rtl/mon/orm_mon_pkg.sv
rtl/mon/orm_mon_snr.sv
rtl/mon/orm_mon_thr.sv
rtl/mon/orm_mon.sv
