# ============================================================================
# unit.mk : record writer bench
# ============================================================================

BENCHES  += wr
wr_TOP   := tb_wr
wr_SRCS  := $(COMMON_RTL) rtl/mdt_wr.v dv/checkers/mdt_wr_chk.sv dv/unit/wr/tb_wr.sv
wr_FLAGS := --timescale 1ns/1ps -DMDT_WR_FRAMES_UNSPACED

TESTS += wr.basic wr.both_lanes wr.wrap4k wr.ring_full wr.fifo_full wr.outstanding \
         wr.axi_err wr.reset_mid wr.random
