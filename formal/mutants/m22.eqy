# m22: orm_cpr_smooth shift_r set by reset, so the res_* registers load once
# more after a reset. They are read only after res_valid_r, which needs
# shift_r and filled_r[CENTER] a clock earlier, and the same reset clears
# filled_r. shift_r and the res_* registers are left unmatched, and the
# partitions that read filled_r take its own logic, so that three clocks of
# history reach back to the reset.

[gold]
read_slang -D SYNTHESIS -D ORM_REDUCED gold/rtl/pkg/orm_pkg.sv gold/rtl/cpr/orm_cpr_pkg.sv gold/rtl/cpr/orm_cpr_smooth.sv gold/rtl/cpr/orm_cpr_div.sv -I gold/rtl/pkg --top orm_cpr_smooth
prep -top orm_cpr_smooth
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -D ORM_REDUCED rtl/pkg/orm_pkg.sv rtl/cpr/orm_cpr_pkg.sv rtl/cpr/orm_cpr_smooth.sv rtl/cpr/orm_cpr_div.sv -I rtl/pkg --top orm_cpr_smooth
prep -top orm_cpr_smooth
memory_map
opt_clean -purge

[match orm_cpr_smooth]
gold-nomatch shift_r
gate-nomatch shift_r
gold-nomatch res_*
gate-nomatch res_*

[partition orm_cpr_smooth]
amend filled_r

[strategy simple]
use sat
depth 3
timeout 60
