# m11: one loop pass past PAIRS in orm_cpr_corr, reduced build

[gold]
read_slang -D SYNTHESIS -D ORM_REDUCED gold/rtl/pkg/orm_pkg.sv gold/rtl/cpr/orm_cpr_pkg.sv gold/rtl/cpr/orm_cpr_corr.sv -I gold/rtl/pkg --top orm_cpr_corr
prep -top orm_cpr_corr
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -D ORM_REDUCED rtl/pkg/orm_pkg.sv rtl/cpr/orm_cpr_pkg.sv rtl/cpr/orm_cpr_corr.sv -I rtl/pkg --top orm_cpr_corr
prep -top orm_cpr_corr
memory_map
opt_clean -purge

[strategy simple]
use sat
depth 2
