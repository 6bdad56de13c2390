# ============================================================================
# unit.mk : mdt_hst unit bench
# ============================================================================

BENCHES  += hst
hst_TOP  := tb_mdt_hst
hst_SRCS := $(COMMON_RTL) rtl/mdt_hst.v rtl/mdt_hst_eng.v rtl/mdt_hst_rd.v \
            dv/checkers/mdt_hst_chk.sv dv/unit/hst/tb_mdt_hst.sv

TESTS += hst.sweep hst.one_bin hst.bin0 hst.last_bin hst.alt_words hst.random \
         hst.fifo_full hst.saturate hst.sizes hst.reset_mid
