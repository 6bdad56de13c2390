# ============================================================================
# unit.mk : mdt_fir unit bench
# ============================================================================

BENCHES  += fir
fir_TOP  := tb_mdt_fir
fir_SRCS := $(COMMON_RTL) rtl/mdt_fir.v dv/checkers/mdt_fir_chk.sv dv/unit/fir/tb_mdt_fir.sv
fir_DEPS := dv/unit/fir/tb_mdt_fir_cases.svh
fir_FLAGS := -Idv/unit/fir

TESTS += fir.random fir.boundary fir.flush fir.sat fir.coded fir.template fir.reset fir.scale fir.cmax
