# m27: orm_cfo_fine settle_r counts down. A miter of the mutated orm_cfo and
# the sources proves the outputs of orm_cfo equal from one power-up state in
# every run that keeps the drift timing rule of ap_not_late. The tasks valid
# and idle split the induction step by valid_d_r[3], bmc checks the first ten
# clocks and cover shows an update applied in both copies and derotated onto
# link C.

[tasks]
valid split
idle split
bmc
cover

# A single step without the split had no answer within 10 minutes. Cover
# traces are written by yosys sim from the witness, because smtbmc took about
# 1.5 minutes to write each one.
[options]
split: mode prove
split: depth 1
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 44
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
valid: read_slang -D SYNTHESIS -D ORM_REDUCED -D ORM_SPLIT=1 --libmap m27.map --top orm_formal_cfo_miter_cfg
idle: read_slang -D SYNTHESIS -D ORM_REDUCED -D ORM_SPLIT=0 --libmap m27.map --top orm_formal_cfo_miter_cfg
~split: read_slang -D SYNTHESIS -D ORM_REDUCED --libmap m27.map --top orm_formal_cfo_miter_cfg
prep -top orm_formal_cfo_miter
memory_map
opt -fast

[file m27.map]
library work orm_pkg.sv, orm_cfo_pkg.sv, orm_cordic_pkg.sv, orm_cordic.sv, orm_cfo_sincos.sv, orm_cfo_rot.sv, orm_cfo_coarse.sv, orm_cfo_fine.sv, orm_cfo.sv, orm_formal_cfo_miter.sv;
library gold gold/orm_cordic.sv, gold/orm_cfo_sincos.sv, gold/orm_cfo_rot.sv, gold/orm_cfo_coarse.sv, gold/orm_cfo_fine.sv, gold/orm_cfo.sv;

[files]
rtl/pkg/orm_pkg.sv
rtl/pkg/orm_preamble.svh
rtl/cfo/orm_cfo_pkg.sv
rtl/cfo/orm_cfo_sin.svh
rtl/common/orm_cordic_pkg.sv
rtl/common/orm_cordic.sv
rtl/cfo/orm_cfo_sincos.sv
rtl/cfo/orm_cfo_rot.sv
rtl/cfo/orm_cfo_coarse.sv
rtl/cfo/orm_cfo_fine.sv
rtl/cfo/orm_cfo.sv
formal/mutants/orm_formal_cfo_miter.sv
gold/orm_cordic.sv gold/rtl/common/orm_cordic.sv
gold/orm_cfo_sincos.sv gold/rtl/cfo/orm_cfo_sincos.sv
gold/orm_cfo_rot.sv gold/rtl/cfo/orm_cfo_rot.sv
gold/orm_cfo_coarse.sv gold/rtl/cfo/orm_cfo_coarse.sv
gold/orm_cfo_fine.sv gold/rtl/cfo/orm_cfo_fine.sv
gold/orm_cfo.sv gold/rtl/cfo/orm_cfo.sv
