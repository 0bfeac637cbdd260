// =============================================================================
// orm_in.f : input unit sources in dependency order
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
rtl/common/orm_ram_1r1w.sv
rtl/in/orm_in_pkg.sv
rtl/in/orm_in.sv
