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
         reg.header
