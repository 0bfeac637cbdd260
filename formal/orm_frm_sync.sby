[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D ORM_REDUCED orm_pkg.sv orm_frm_pkg.sv orm_frm_sync.sv orm_formal_frm_sync.sv --top orm_formal_frm_sync
prep -top orm_formal_frm_sync

[files]
../rtl/pkg/orm_pkg.sv
../rtl/pkg/orm_preamble.svh
../rtl/frm/orm_frm_pkg.sv
../rtl/frm/orm_frm_sync.sv
orm_formal_frm_sync.sv
