[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -D FORMAL orm_pkg.sv orm_mon_pkg.sv orm_csr_pkg.sv orm_csr.sv orm_formal_csr.sv --top orm_formal_csr
prep -top orm_formal_csr

[files]
../rtl/pkg/orm_pkg.sv
../rtl/pkg/orm_preamble.svh
../rtl/mon/orm_mon_pkg.sv
../rtl/csr/orm_csr_pkg.sv
../rtl/csr/orm_csr.sv
orm_formal_csr.sv
