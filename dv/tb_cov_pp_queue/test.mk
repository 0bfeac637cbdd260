# =============================================================================
# test.mk : ping-pong queue reads past DEPTH
# =============================================================================

TESTS += common_pp_queue_range
common_pp_queue_range_TOP     := orm_pp_queue_range_tb
common_pp_queue_range_FILES   := dv/tb_cov_pp_queue/files.f
common_pp_queue_range_DEFINES :=
common_pp_queue_range_GEN     :=
common_pp_queue_range_ARGS    :=
