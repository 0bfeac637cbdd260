# m12: orm_cpr ring address wraps one word early. A miter of the mutated copy
# and the sources proves every signal that leaves the ring block equal from
# one power-up state, for a free watched word of the ring. m12.eqy proves the
# rest of orm_cpr equal with those signals cut. The script runs no opt pass,
# which would remove the hold path of watch_r and free it on every clock.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D ORM_REDUCED --libmap m12.map --top orm_formal_cpr_ring_miter_cfg
prep -top orm_formal_cpr_ring_miter

[file m12.map]
library work orm_pkg.sv, orm_cordic_pkg.sv, orm_cordic.sv, orm_ram_1r1w.sv, fakeregfile_128x64.v, orm_cpr_pkg.sv, orm_cpr_corr.sv, orm_cpr_raw.sv, orm_cpr_div.sv, orm_cpr_smooth.sv, orm_cpr_interp.sv, orm_cpr_rotate.sv, orm_cpr_pilot.sv, orm_cpr_nrg.sv, orm_cpr.sv, orm_formal_cpr_ring_miter.sv;
library gold gold/orm_cpr.sv;

[files]
rtl/pkg/orm_pkg.sv
rtl/pkg/orm_preamble.svh
rtl/common/orm_cordic_pkg.sv
rtl/common/orm_cordic.sv
rtl/common/orm_ram_1r1w.sv
dv/macros/fakeregfile_128x64.v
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
formal/mutants/orm_formal_cpr_ring_miter.sv
gold/orm_cpr.sv gold/rtl/cpr/orm_cpr.sv
