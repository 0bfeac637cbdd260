# m27: orm_cfo_fine settle_r counts down. A miter of the mutated copy and the
# sources proves that both apply the same updates from one power-up state in
# every run that keeps the drift timing rule of ap_not_late. The task prove
# runs the induction with a step of one clock, bmc checks the first six clocks
# and cover shows updates applied after the two counters differed.

[tasks]
prove
bmc
cover

# A seventh clock of bmc had no answer within 10 minutes.
[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D ORM_REDUCED --libmap m27.map --top orm_formal_cfo_fine_miter_cfg
prep -top orm_formal_cfo_fine_miter
memory_map
opt -fast

[file m27.map]
library work orm_pkg.sv, orm_cfo_pkg.sv, orm_cfo_fine.sv, orm_formal_cfo_fine_miter.sv;
library gold gold/orm_cfo_fine.sv;

[files]
rtl/pkg/orm_pkg.sv
rtl/pkg/orm_preamble.svh
rtl/cfo/orm_cfo_pkg.sv
rtl/cfo/orm_cfo_sin.svh
rtl/cfo/orm_cfo_fine.sv
formal/mutants/orm_formal_cfo_fine_miter.sv
gold/orm_cfo_fine.sv gold/rtl/cfo/orm_cfo_fine.sv
