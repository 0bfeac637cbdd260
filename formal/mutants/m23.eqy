# m23: orm_in blank_s5_r set by reset. The flag is read only with valid_s5_r,
# which the same reset clears. Both registers are left unmatched, so the
# outputs are compared over two clocks of history through them.

[gold]
read_slang -D SYNTHESIS -D ORM_REDUCED gold/rtl/pkg/orm_pkg.sv gold/rtl/common/orm_ram_1r1w.sv gold/rtl/in/orm_in_pkg.sv gold/rtl/in/orm_in.sv -I gold/rtl/pkg --top orm_in
prep -top orm_in
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -D ORM_REDUCED rtl/pkg/orm_pkg.sv rtl/common/orm_ram_1r1w.sv rtl/in/orm_in_pkg.sv rtl/in/orm_in.sv -I rtl/pkg --top orm_in
prep -top orm_in
memory_map
opt_clean -purge

[match orm_in]
gold-nomatch blank_s5_r
gate-nomatch blank_s5_r
gold-nomatch valid_s5_r
gate-nomatch valid_s5_r

[strategy simple]
use sat
depth 2
