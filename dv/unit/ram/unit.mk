# ============================================================================
# unit.mk : SRAM macro wrapper check with the PDK macro models
# ============================================================================

# Icarus with the PDK's SRAM models, so it runs beside make test in make check
RAM_CHECK_DIR  = $(BUILD)/ram
RAM_CHECK_TB  := dv/unit/ram/tb_ram_macro.sv
RAM_CHECK_RTL := rtl/common/mdt_ram_sp_macro.v rtl/common/mdt_ram_2p_macro.v
RAM_CHECK_V    = $(SRAM_VDIR)/RM_IHPSG13_1P_256x32_c2_bm_bist.v \
                 $(SRAM_VDIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                 $(SRAM_VDIR)/RM_IHPSG13_2P_256x32_c2_bm_bist.v \
                 $(SRAM_VDIR)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

.PHONY: ram-check

ram-check:
	@mkdir -p $(RAM_CHECK_DIR)
	@for file in $(RAM_CHECK_V); do \
	  test -f $$file || { echo "RAM FAIL missing $$file"; exit 1; }; done
	@command -v $(IVERILOG) > /dev/null || { echo "RAM FAIL missing $(IVERILOG)"; exit 1; }
	@$(IVERILOG) -g2012 -gno-specify -DFUNCTIONAL -s tb_ram_macro -o $(RAM_CHECK_DIR)/tb_ram_macro.vvp \
	  $(RAM_CHECK_RTL) $(RAM_CHECK_V) $(RAM_CHECK_TB) > $(RAM_CHECK_DIR)/build.log 2>&1 || \
	  { cat $(RAM_CHECK_DIR)/build.log; echo "RAM FAIL build"; exit 1; }
	@$(VVP) -n $(RAM_CHECK_DIR)/tb_ram_macro.vvp > $(RAM_CHECK_DIR)/run.log 2>&1; \
	  rc=$$?; grep '^RAM ' $(RAM_CHECK_DIR)/run.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^RAM PASS' $(RAM_CHECK_DIR)/run.log || \
	    grep -q '^RAM FAIL' $(RAM_CHECK_DIR)/run.log; then \
	    echo "RAM FAIL (log $(RAM_CHECK_DIR)/run.log)"; exit 1; fi
