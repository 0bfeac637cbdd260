// =============================================================================
// orm_frm.f : framer sources
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
rtl/frm/orm_frm_pkg.sv
rtl/frm/orm_frm_corr.sv
rtl/frm/orm_frm_align.sv
rtl/frm/orm_frm_prbs.sv
rtl/frm/orm_frm_pchk.sv
rtl/frm/orm_frm_sync.sv
rtl/frm/orm_frm.sv
