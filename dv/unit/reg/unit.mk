# ============================================================================
# unit.mk : register file bench
# ============================================================================

BENCHES   += reg
reg_TOP   := tb_reg
reg_SRCS  := $(COMMON_RTL) rtl/mdt_reg.v rtl/mdt_reg_stat.v \
             dv/checkers/mdt_reg_chk.sv dv/unit/reg/tb_reg.sv \
             dv/unit/reg/mdt_regs_dpi.c
reg_DEPS  := sw/mdt_regs.h
reg_FLAGS := --timescale 1ns/1ps -CFLAGS -I$(CURDIR)/sw

TESTS += reg.reset_values reg.access reg.legal reg.pstrb reg.w1c reg.stat \
         reg.cmd reg.tpl reg.tpl_stats reg.limits reg.ring reg.reset_mid reg.random \
         reg.header reg.bins_max reg.strb_zero reg.tpl_sign reg.back_to_back

# The same bench on a register block built for 512 bins, where CFG_BINS
# refuses 1,024 and 2,048 and resets to 512
BENCHES      += reg512
reg512_TOP   := tb_reg
reg512_SRCS  := $(reg_SRCS)
reg512_DEPS  := $(reg_DEPS)
reg512_FLAGS := $(reg_FLAGS) -GMAX_BINS=512

TESTS += reg512.reset_values reg512.bins_max reg512.legal reg512.pstrb reg512.limits \
         reg512.random
