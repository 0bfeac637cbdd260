// =============================================================================
// orm_bcjr.f : detector array sources in dependency order
// =============================================================================

+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
rtl/common/orm_pp_queue.sv
rtl/common/orm_ram_sp.sv
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
rtl/bcjr/orm_bcjr_pkg.sv
rtl/bcjr/orm_bcjr_bm.sv
rtl/bcjr/orm_bcjr_acs.sv
rtl/bcjr/orm_bcjr_combine.sv
rtl/bcjr/orm_bcjr_rec.sv
rtl/bcjr/orm_bcjr_dim.sv
rtl/bcjr/orm_bcjr_engine.sv
rtl/bcjr/orm_bcjr_load.sv
rtl/bcjr/orm_bcjr_dispatch.sv
rtl/bcjr/orm_bcjr_collect.sv
rtl/bcjr/orm_bcjr.sv
