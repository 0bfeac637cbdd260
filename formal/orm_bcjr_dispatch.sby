[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL orm_pkg.sv orm_bcjr_pkg.sv orm_bcjr_dispatch.sv orm_bcjr_collect.sv orm_formal_bcjr_dispatch.sv --top orm_formal_bcjr_dispatch
prep -top orm_formal_bcjr_dispatch

[files]
../rtl/pkg/orm_pkg.sv
../rtl/pkg/orm_preamble.svh
../rtl/bcjr/orm_bcjr_pkg.sv
../rtl/bcjr/orm_bcjr_dispatch.sv
../rtl/bcjr/orm_bcjr_collect.sv
orm_formal_bcjr_dispatch.sv
