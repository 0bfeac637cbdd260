rtl/common/orm_cordic_pkg.sv
rtl/common/orm_cordic.sv
+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_common/orm_cordic_check.sv
dv/tb_common/orm_cordic_tb.sv
