+incdir+rtl/pkg
+incdir+rtl/cfo
rtl/pkg/orm_pkg.sv
rtl/cfo/orm_cfo_pkg.sv
rtl/meq/orm_meq_pkg.sv
rtl/meq/orm_meq_fir.sv
rtl/meq/orm_meq.sv
