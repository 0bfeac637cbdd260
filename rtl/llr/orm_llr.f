// =============================================================================
// orm_llr.f : bit LLR and output FIFO sources in dependency order
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
rtl/common/orm_ram_1r1w.sv
rtl/llr/orm_llr_pkg.sv
rtl/llr/orm_llr_calc.sv
rtl/llr/orm_llr_fifo.sv
rtl/llr/orm_llr.sv
