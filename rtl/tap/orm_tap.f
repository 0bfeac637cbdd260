+incdir+rtl/pkg
+incdir+rtl/cfo
rtl/pkg/orm_pkg.sv
rtl/common/orm_cordic_pkg.sv
rtl/common/orm_ram_1r1w.sv
rtl/common/orm_cordic.sv
rtl/common/orm_recip.sv
rtl/cfo/orm_cfo_pkg.sv
rtl/cfo/orm_cfo_sincos.sv
rtl/cfo/orm_cfo_rot.sv
rtl/meq/orm_meq_pkg.sv
rtl/meq/orm_meq_fir.sv
rtl/tap/orm_tap_pkg.sv
rtl/tap/orm_tap_phase.sv
rtl/tap/orm_tap_pass.sv
rtl/tap/orm_tap_err.sv
rtl/tap/orm_tap_dd.sv
rtl/tap/orm_tap_grad.sv
rtl/tap/orm_tap_acc.sv
rtl/tap/orm_tap_track.sv
rtl/tap/orm_tap.sv
