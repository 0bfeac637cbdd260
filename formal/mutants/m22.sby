# m22: orm_cpr_smooth shift_r set by reset. A miter of the mutated copy and
# the sources proves their outputs equal from one power-up state. The task
# prove runs the whole induction, and bmc checks the first clocks and carries
# the planted fault.
#
# Of the solvers tried only cvc5 answered the induction step, and only with
# --noincr, because in incremental mode it had no answer within 10 minutes. A
# failing step then ends as ERROR without a trace. To debug one, run the task
# with the engine "smtbmc --nopresat cvc5", which writes the trace of a
# failing step but does not finish a passing one.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 3

[engines]
prove: smtbmc cvc5 -- --noincr
bmc: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D ORM_REDUCED --libmap m22.map --top orm_formal_cpr_smooth_miter_cfg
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
