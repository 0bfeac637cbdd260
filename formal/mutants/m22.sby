# m22: orm_cpr_smooth shift_r set by reset. A miter of the mutated copy and
# the sources proves their outputs equal from one power-up state. The tasks
# valid and idle split its induction step by res_valid_r, and bmc checks the
# first clocks without the split.

[tasks]
valid split
idle split
bmc

[options]
split: mode prove
split: depth 1
bmc: mode bmc
bmc: depth 3

[engines]
smtbmc bitwuzla

[script]
valid: read_slang -D SYNTHESIS -D ORM_REDUCED -D ORM_SPLIT=1 --libmap m22.map --top orm_formal_cpr_smooth_miter_cfg
idle: read_slang -D SYNTHESIS -D ORM_REDUCED -D ORM_SPLIT=0 --libmap m22.map --top orm_formal_cpr_smooth_miter_cfg
bmc: read_slang -D SYNTHESIS -D ORM_REDUCED --libmap m22.map --top orm_formal_cpr_smooth_miter_cfg
prep -top orm_formal_cpr_smooth_miter
memory_map
opt -fast

[file m22.map]
library work orm_pkg.sv, orm_cpr_pkg.sv, orm_cpr_div.sv, orm_cpr_smooth.sv, orm_formal_cpr_smooth_miter.sv;
library gold gold/orm_cpr_div.sv, gold/orm_cpr_smooth.sv;

[files]
rtl/pkg/orm_pkg.sv
rtl/pkg/orm_preamble.svh
rtl/cpr/orm_cpr_pkg.sv
rtl/cpr/orm_cpr_div.sv
rtl/cpr/orm_cpr_smooth.sv
formal/mutants/orm_formal_cpr_smooth_miter.sv
gold/orm_cpr_div.sv gold/rtl/cpr/orm_cpr_div.sv
gold/orm_cpr_smooth.sv gold/rtl/cpr/orm_cpr_smooth.sv
