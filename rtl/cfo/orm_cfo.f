+incdir+rtl/pkg
+incdir+rtl/cfo
rtl/pkg/orm_pkg.sv
rtl/common/orm_cordic_pkg.sv
rtl/common/orm_cordic.sv
rtl/cfo/orm_cfo_pkg.sv
rtl/cfo/orm_cfo_sincos.sv
rtl/cfo/orm_cfo_rot.sv
rtl/cfo/orm_cfo_coarse.sv
rtl/cfo/orm_cfo_fine.sv
rtl/cfo/orm_cfo.sv
