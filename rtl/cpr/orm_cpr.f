// =============================================================================
// orm_cpr.f : carrier phase recovery sources
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
rtl/common/orm_cordic_pkg.sv
rtl/common/orm_cordic.sv
rtl/common/orm_ram_1r1w.sv
rtl/cpr/orm_cpr_pkg.sv
rtl/cpr/orm_cpr_corr.sv
rtl/cpr/orm_cpr_raw.sv
rtl/cpr/orm_cpr_div.sv
rtl/cpr/orm_cpr_smooth.sv
rtl/cpr/orm_cpr_interp.sv
rtl/cpr/orm_cpr_rotate.sv
rtl/cpr/orm_cpr_pilot.sv
rtl/cpr/orm_cpr_nrg.sv
rtl/cpr/orm_cpr.sv
