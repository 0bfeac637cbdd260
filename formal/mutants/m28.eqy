# m28: orm_csr takes word[24:16] into the 8-bit lof_pilot_run field. The
# assignment drops bit 24 again, so both netlists are the same after reading.

[gold]
read_slang -D SYNTHESIS -D ORM_REDUCED gold/rtl/pkg/orm_pkg.sv gold/rtl/mon/orm_mon_pkg.sv gold/rtl/csr/orm_csr_pkg.sv gold/rtl/csr/orm_csr.sv -I gold/rtl/pkg --top orm_csr
prep -top orm_csr
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -D ORM_REDUCED rtl/pkg/orm_pkg.sv rtl/mon/orm_mon_pkg.sv rtl/csr/orm_csr_pkg.sv rtl/csr/orm_csr.sv -I rtl/pkg --top orm_csr
prep -top orm_csr
memory_map
opt_clean -purge

[strategy simple]
use sat
depth 2
