# m32: orm_csr takes word[32:16] into the 16-bit div_mse_thr field. Bit 32
# lies past the end of the word, and the assignment drops it again, so both
# netlists are the same after reading. The front end is told to accept the
# select past the end, which the language gives a defined value.

[gold]
read_slang -Wno-range-oob -D SYNTHESIS -D ORM_REDUCED gold/rtl/pkg/orm_pkg.sv gold/rtl/mon/orm_mon_pkg.sv gold/rtl/csr/orm_csr_pkg.sv gold/rtl/csr/orm_csr.sv -I gold/rtl/pkg --top orm_csr
prep -top orm_csr
memory_map
opt_clean -purge

[gate]
read_slang -Wno-range-oob -D SYNTHESIS -D ORM_REDUCED rtl/pkg/orm_pkg.sv rtl/mon/orm_mon_pkg.sv rtl/csr/orm_csr_pkg.sv rtl/csr/orm_csr.sv -I rtl/pkg --top orm_csr
prep -top orm_csr
memory_map
opt_clean -purge

[strategy simple]
use sat
depth 2
