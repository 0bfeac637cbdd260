# m22: orm_cpr_smooth shift_r set by reset. Proves, on the mutant and on the
# sources, that the flag's reset value is overwritten before filled_r lets it
# be read, and that a result stage that is read was loaded under both flags.
# scripts/formal_cones.py shows that nothing else reads the flag or the
# result stage, which together make the two designs equal after a reset.

[tasks]
mutant
source

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
mutant: read_slang -D SYNTHESIS -D ORM_REDUCED orm_pkg.sv orm_cpr_pkg.sv orm_cpr_div.sv orm_cpr_smooth.sv orm_formal_cpr_smooth_flag.sv --top orm_cpr_smooth
source: read_slang -D SYNTHESIS -D ORM_REDUCED orm_pkg.sv orm_cpr_pkg.sv orm_cpr_div.sv gold_smooth.sv orm_formal_cpr_smooth_flag.sv --top orm_cpr_smooth
prep -top orm_cpr_smooth

[files]
rtl/pkg/orm_pkg.sv
rtl/pkg/orm_preamble.svh
rtl/cpr/orm_cpr_pkg.sv
rtl/cpr/orm_cpr_div.sv
rtl/cpr/orm_cpr_smooth.sv
formal/mutants/orm_formal_cpr_smooth_flag.sv
gold_smooth.sv gold/rtl/cpr/orm_cpr_smooth.sv
