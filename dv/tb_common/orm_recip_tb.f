rtl/common/orm_recip.sv
+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_common/orm_recip_check.sv
dv/tb_common/orm_recip_tb.sv
