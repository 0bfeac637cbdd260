[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL orm_pp_queue.sv orm_formal_pp_queue.sv --top orm_formal_pp_queue
prep -top orm_formal_pp_queue

[files]
../rtl/common/orm_pp_queue.sv
orm_formal_pp_queue.sv
