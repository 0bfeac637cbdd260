# =============================================================================
# test.mk : common-block unit tests
# =============================================================================

TESTS += common_reset_pipe
common_reset_pipe_TOP     := orm_reset_pipe_tb
common_reset_pipe_FILES   := dv/tb_common/orm_reset_pipe_tb.f
common_reset_pipe_DEFINES :=
common_reset_pipe_GEN     :=
common_reset_pipe_ARGS    :=

TESTS += common_fifo
common_fifo_TOP     := orm_fifo_tb
common_fifo_FILES   := dv/tb_common/orm_fifo_tb.f
common_fifo_DEFINES :=
common_fifo_GEN     :=
common_fifo_ARGS    :=

TESTS += common_pp_queue
common_pp_queue_TOP     := orm_pp_queue_tb
common_pp_queue_FILES   := dv/tb_common/orm_pp_queue_tb.f
common_pp_queue_DEFINES :=
common_pp_queue_GEN     :=
common_pp_queue_ARGS    :=

TESTS += common_ram
common_ram_TOP     := orm_ram_tb
common_ram_FILES   := dv/tb_common/orm_ram_tb.f
common_ram_DEFINES :=
common_ram_GEN     :=
common_ram_ARGS    :=

TESTS += common_cordic
common_cordic_TOP     := orm_cordic_tb
common_cordic_FILES   := dv/tb_common/orm_cordic_tb.f
common_cordic_DEFINES :=
common_cordic_GEN     := python3 dv/tb_common/gen_common.py cordic --out $(TEST_DIR)
common_cordic_ARGS    := +dir=$(TEST_DIR)

TESTS += common_recip
common_recip_TOP     := orm_recip_tb
common_recip_FILES   := dv/tb_common/orm_recip_tb.f
common_recip_DEFINES :=
common_recip_GEN     := python3 dv/tb_common/gen_common.py recip --out $(TEST_DIR)
common_recip_ARGS    := +dir=$(TEST_DIR)
