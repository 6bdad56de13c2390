# ============================================================================
# unit.mk : mdt_hst unit bench
# ============================================================================

BENCHES  += hst
hst_TOP  := tb_mdt_hst
hst_SRCS := $(COMMON_RTL) rtl/mdt_hst.v rtl/mdt_hst_eng.v rtl/mdt_hst_rd.v \
            dv/checkers/mdt_hst_chk.sv dv/unit/hst/tb_mdt_hst.sv

TESTS += hst.sweep hst.one_bin hst.bin0 hst.last_bin hst.alt_words hst.random \
         hst.fifo_full hst.saturate hst.sizes hst.reset_mid

# The same bench on a histogram built for 512 bins, where the checker's
# bin and readout size checks are elaborated
BENCHES      += hst512
hst512_TOP   := tb_mdt_hst
hst512_SRCS  := $(hst_SRCS)
hst512_FLAGS := -GMAX_BINS=512

TESTS += hst512.sweep hst512.one_bin hst512.bin0 hst512.last_bin hst512.alt_words \
         hst512.random hst512.fifo_full hst512.saturate hst512.sizes hst512.reset_mid
