rtl/common/orm_reset_pipe.sv
+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_common/orm_reset_pipe_check.sv
dv/tb_common/orm_reset_pipe_tb.sv
