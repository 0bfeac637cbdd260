rtl/common/orm_pp_queue.sv
+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_common/orm_pp_queue_check.sv
dv/tb_common/orm_pp_queue_tb.sv
