// =============================================================================
// orm_mon.f : event counter sources in dependency order
// =============================================================================

+incdir+rtl/pkg
rtl/mon/orm_mon_pkg.sv
rtl/mon/orm_mon.sv
