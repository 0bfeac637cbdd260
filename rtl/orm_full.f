// =============================================================================
// orm_full.f : full-size design sources in dependency order
// =============================================================================

+incdir+rtl/pkg
+incdir+rtl/cfo

// Package and common blocks
rtl/pkg/orm_pkg.sv
rtl/common/orm_cordic_pkg.sv
rtl/common/orm_reset_pipe.sv
rtl/common/orm_fifo.sv
rtl/common/orm_pp_queue.sv
rtl/common/orm_ram_sp.sv
rtl/common/orm_ram_1r1w.sv
rtl/common/orm_cordic.sv
rtl/common/orm_recip.sv

// orm_in
rtl/in/orm_in_pkg.sv
rtl/in/orm_in.sv

// orm_frm
rtl/frm/orm_frm_pkg.sv
rtl/frm/orm_frm_corr.sv
rtl/frm/orm_frm_align.sv
rtl/frm/orm_frm_prbs.sv
rtl/frm/orm_frm_pchk.sv
rtl/frm/orm_frm_sync.sv
rtl/frm/orm_frm.sv

// orm_cfo
rtl/cfo/orm_cfo_pkg.sv
rtl/cfo/orm_cfo_sincos.sv
rtl/cfo/orm_cfo_rot.sv
rtl/cfo/orm_cfo_coarse.sv
rtl/cfo/orm_cfo_fine.sv
rtl/cfo/orm_cfo.sv

// orm_meq
rtl/meq/orm_meq_pkg.sv
rtl/meq/orm_meq_fir.sv
rtl/meq/orm_meq.sv

// orm_tap
rtl/tap/orm_tap_pkg.sv
rtl/tap/orm_tap_phase.sv
rtl/tap/orm_tap_pass.sv
rtl/tap/orm_tap_err.sv
rtl/tap/orm_tap_dd.sv
rtl/tap/orm_tap_grad.sv
rtl/tap/orm_tap_acc.sv
rtl/tap/orm_tap_track.sv
rtl/tap/orm_tap.sv

// orm_cpr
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

// orm_tgt
rtl/tgt/orm_tgt_pkg.sv
rtl/tgt/orm_tgt_acc.sv
rtl/tgt/orm_tgt_solve.sv
rtl/tgt/orm_tgt.sv

// orm_bcjr
rtl/bcjr/orm_bcjr_pkg.sv
rtl/bcjr/orm_bcjr_bm.sv
rtl/bcjr/orm_bcjr_acs.sv
rtl/bcjr/orm_bcjr_combine.sv
rtl/bcjr/orm_bcjr_rec.sv
rtl/bcjr/orm_bcjr_dim.sv
rtl/bcjr/orm_bcjr_engine.sv
rtl/bcjr/orm_bcjr_load.sv
rtl/bcjr/orm_bcjr_dispatch.sv
rtl/bcjr/orm_bcjr_collect.sv
rtl/bcjr/orm_bcjr.sv

// orm_llr
rtl/llr/orm_llr_pkg.sv
rtl/llr/orm_llr_calc.sv
rtl/llr/orm_llr_fifo.sv
rtl/llr/orm_llr.sv

// orm_mon
rtl/mon/orm_mon_pkg.sv
rtl/mon/orm_mon_snr.sv
rtl/mon/orm_mon_thr.sv
rtl/mon/orm_mon.sv

// orm_csr
rtl/csr/orm_csr_pkg.sv
rtl/csr/orm_csr.sv

// orm_top
rtl/top/orm_top.sv
