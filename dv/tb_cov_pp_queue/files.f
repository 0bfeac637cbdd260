// =============================================================================
// files.f : ping-pong queue range bench sources
// =============================================================================

rtl/common/orm_pp_queue.sv
+incdir+rtl/pkg
rtl/pkg/orm_pkg.sv
dv/tb_common/orm_tb_common_pkg.sv
dv/tb_cov_pp_queue/orm_pp_queue_range_check.sv
dv/tb_cov_pp_queue/orm_pp_queue_range_tb.sv
