rtl/common/orm_ram_sp.sv
rtl/common/orm_ram_1r1w.sv
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_common/orm_ram_sp_check.sv
dv/tb_common/orm_ram_1r1w_check.sv
dv/tb_common/orm_ram_tb.sv
