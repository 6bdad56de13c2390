# ============================================================================
# unit.mk : mdt_ffw, mdt_xsp and mdt_fiv bench
# ============================================================================

SDF_RTL := rtl/mdt_twiddle_rom.v rtl/mdt_sdf_dly.v rtl/mdt_sdf_bf.v rtl/mdt_sdf_tw.v \
           rtl/mdt_sdf_core.v rtl/mdt_sdf_plan.v rtl/mdt_ffw.v rtl/mdt_xsp.v rtl/mdt_fiv.v

BENCHES  += sdf
sdf_TOP  := tb_mdt_sdf
sdf_SRCS := $(COMMON_RTL) $(SDF_RTL) dv/checkers/mdt_sdf_chk.sv dv/unit/sdf/tb_mdt_sdf.sv
sdf_FLAGS := -DSDF_MODEL='"$(CURDIR)/dv/model/sdf_fixed.py"'

TESTS += sdf.ffw sdf.gaps sdf.size_change sdf.delay sdf.sqnr sdf.lowcount sdf.saturate \
         sdf.bitexact sdf.reset_mid sdf.tpl_asat sdf.edge sdf.tpl_range sdf.auto_toggle \
         sdf.bound_edge sdf.product_sat

.PHONY: sdf-sqnr
sdf-sqnr: bench-sdf
	@scripts/run_tests.sh $(BUILD) "$(KNOWN_FAILURES)" sdf.sqnr sdf.lowcount sdf.tpl_range; rc=$$?; \
	  grep -h "^SQNR" $(BUILD)/logs/sdf.sqnr.log $(BUILD)/logs/sdf.lowcount.log \
	    $(BUILD)/logs/sdf.tpl_range.log \
	    || { echo "SQNR summary missing"; rc=1; }; \
	  exit $$rc
