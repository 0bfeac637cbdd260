rtl/common/orm_fifo.sv
+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_common/orm_fifo_check.sv
dv/tb_common/orm_fifo_tb.sv
