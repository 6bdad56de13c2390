# ============================================================================
# unit.mk : mdt_ffw, mdt_xsp and mdt_fiv bench
# ============================================================================

SDF_RTL := rtl/mdt_twiddle_rom.v rtl/mdt_sdf_dly.v rtl/mdt_sdf_bf.v rtl/mdt_sdf_tw.v \
           rtl/mdt_sdf_core.v rtl/mdt_sdf_plan.v rtl/mdt_ffw_ctl.v rtl/mdt_ffw.v rtl/mdt_xsp.v \
           rtl/mdt_fiv_ctl.v rtl/mdt_fiv.v

BENCHES  += sdf
sdf_TOP  := tb_mdt_sdf
sdf_SRCS := $(COMMON_RTL) $(SDF_RTL) dv/checkers/mdt_sdf_chk.sv dv/unit/sdf/tb_mdt_sdf.sv
sdf_FLAGS := -DSDF_MODEL='"$(CURDIR)/dv/model/sdf_fixed.py"'

TESTS += sdf.ffw sdf.gaps sdf.size_change sdf.delay sdf.sqnr sdf.lowcount sdf.saturate \
         sdf.bitexact sdf.reset_mid sdf.tpl_asat sdf.edge sdf.tpl_range sdf.auto_toggle \
         sdf.bound_edge sdf.product_sat

# The same bench on transforms built for 256 points (8 stages). Every case
# runs at the sizes up to MAX_BINS; size_change needs all four sizes.
BENCHES     += sdf256
sdf256_TOP  := tb_mdt_sdf
sdf256_SRCS := $(sdf_SRCS)
sdf256_FLAGS := $(sdf_FLAGS) -GMAX_BINS=256

TESTS += sdf256.ffw sdf256.gaps sdf256.delay sdf256.sqnr sdf256.lowcount sdf256.saturate \
         sdf256.bitexact sdf256.reset_mid sdf256.tpl_asat sdf256.edge sdf256.tpl_range \
         sdf256.auto_toggle sdf256.bound_edge sdf256.product_sat

# 512 points (9 stages), the odd stage count whose last slot has one position
BENCHES     += sdf512
sdf512_TOP  := tb_mdt_sdf
sdf512_SRCS := $(sdf_SRCS)
sdf512_FLAGS := $(sdf_FLAGS) -GMAX_BINS=512

TESTS += sdf512.bitexact sdf512.delay sdf512.sqnr sdf512.edge sdf512.reset_mid sdf512.auto_toggle

.PHONY: sdf-sqnr
sdf-sqnr: bench-sdf
	@scripts/run_tests.sh $(BUILD) "$(KNOWN_FAILURES)" sdf.sqnr sdf.lowcount sdf.tpl_range; rc=$$?; \
	  grep -h "^SQNR" $(BUILD)/logs/sdf.sqnr.log $(BUILD)/logs/sdf.lowcount.log \
	    $(BUILD)/logs/sdf.tpl_range.log \
	    || { echo "SQNR summary missing"; rc=1; }; \
	  exit $$rc
