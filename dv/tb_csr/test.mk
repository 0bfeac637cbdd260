# =============================================================================
# test.mk : register unit and event counter tests at both builds
# =============================================================================

TESTS += csr_full
csr_full_TOP     := tb_orm_csr
csr_full_FILES   := dv/tb_csr/files.f
csr_full_DEFINES :=
csr_full_GEN     :=
csr_full_ARGS    := +test=csr_full +seed=$(SEED)

TESTS += csr_reduced
csr_reduced_TOP     := tb_orm_csr
csr_reduced_FILES   := dv/tb_csr/files.f
csr_reduced_DEFINES := ORM_REDUCED
csr_reduced_GEN     :=
csr_reduced_ARGS    := +test=csr_reduced +seed=$(SEED)
