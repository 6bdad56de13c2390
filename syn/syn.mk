# ============================================================================
# syn.mk : synthesis reports and pre-placement timing
# ============================================================================

FLOW_BASE     = $(FLOW_DIR)/results/ihp-sg13g2/$(SYNTH_UNIT)/base
FLOW_REPORTS  = $(FLOW_DIR)/reports/ihp-sg13g2/$(SYNTH_UNIT)/base
STA_NETLIST  ?= $(FLOW_BASE)/1_2_yosys.v
STA_CORNERS  ?= slow fast
STA_DIR       = $(BUILD)/sta$(if $(filter-out mdt_top,$(SYNTH_UNIT)),_$(SYNTH_UNIT))
STA_MARGIN   ?= 3.0
SRAM_TYP_LIBS = $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_typ_1p20V_25C.lib)

.PHONY: synth-report sta sta-selftest

# Area per unit from the hierarchical stat of the last flow run, or the
# totals of a run of one unit or block with MDT_UNIT set
SYNTH_UNIT = $(or $(MDT_UNIT),mdt_top)

synth-report:
	@python3 syn/syn_report.py area $(FLOW_REPORTS)/synth_stat.txt $(SRAM_TYP_LIBS) \
	  $(if $(filter-out mdt_top,$(SYNTH_UNIT)),--unit $(SYNTH_UNIT))

# OpenSTA at both corners on the synthesized netlist, ideal clocks, with the
# untimed-path, flop-driven input and reset tree checks. The checks are first
# run on the small cases of dv/tests/cases/sta, which must pass and fail as
# listed. With MDT_UNIT set, the netlist of make synth for that unit is timed
# alone and its rst_n is the root of the reset tree. A layout block of
# config.mk has a top module of another name and is refused.
STA_BLOCK_TOP = $(shell sed -n 's/^MDT_BLOCK_TOP_$(SYNTH_UNIT) *= *//p' syn/config.mk)
STA_REFUSED   = $(SYNTH_UNIT) is a layout block with the top module $(STA_BLOCK_TOP), \
                make sta times mdt_top or one unit

sta: sta-selftest
	@test -z "$(STA_BLOCK_TOP)" || { echo "STA FAIL $(STA_REFUSED)"; exit 1; }
	@test -f $(STA_NETLIST) || { echo "STA FAIL missing netlist $(STA_NETLIST)"; exit 1; }
	@rm -rf $(STA_DIR) && mkdir -p $(STA_DIR)
	@for corner in $(STA_CORNERS); do \
	  STA_TOP=$(SYNTH_UNIT) MDT_UNIT=$(SYNTH_UNIT) STA_CHECKS=1 \
	  STA_NETLIST=$(STA_NETLIST) STA_SDC=$(CURDIR)/syn/mdt_top.sdc STA_CORNER=$$corner \
	  STA_OUT=$(abspath $(STA_DIR)) STA_MARGIN=$(STA_MARGIN) \
	    sta -no_init -no_splash -exit syn/sta.tcl > $(STA_DIR)/$$corner.log 2>&1 & \
	done; wait; \
	for corner in $(STA_CORNERS); do \
	  grep '^STA\|^worst slack' $(STA_DIR)/$$corner.log; \
	  if ! grep -q "^STA $$corner done" $(STA_DIR)/$$corner.log; then \
	    tail -20 $(STA_DIR)/$$corner.log; echo "STA FAIL $$corner"; exit 1; fi; \
	done
	@python3 syn/syn_report.py sta $(STA_DIR) $(STA_CORNERS) --margin $(STA_MARGIN) \
	  > $(STA_DIR)/summary.txt; \
	  rc=$$?; cat $(STA_DIR)/summary.txt; \
	  python3 syn/sta_check.py $(STA_DIR) $(STA_CORNERS) --waivers syn/sta_waivers.txt \
	  > $(STA_DIR)/checks.txt; \
	  checks=$$?; cat $(STA_DIR)/checks.txt; \
	  if [ $$rc -eq 2 ]; then echo "STA FAIL margin $(STA_MARGIN) ns"; fi; \
	  if [ $$rc -ne 0 ] && [ $$rc -ne 2 ]; then echo "STA FAIL report"; fi; \
	  if [ $$checks -eq 2 ]; then echo "STA FAIL untimed path, flop-driven input or reset"; fi; \
	  if [ $$checks -ne 0 ] && [ $$checks -ne 2 ]; then echo "STA FAIL check report"; fi; \
	  if [ $$rc -ne 0 ] || [ $$checks -ne 0 ]; then exit 1; fi; echo "STA DONE"

# Each case of the checks must give its listed result
sta-selftest:
	@bash syn/sta_selftest.sh $(STA_DIR)_selftest

# ----------------------------------------------------------------------------
# Multiplier mapping study (outside CI)
# ----------------------------------------------------------------------------
MUL_DIR       = $(FLOW_DIR)/mul
MUL_RESULTS   = results/ihp-sg13g2/mdt_mul_study/base
MUL_REPORTS   = reports/ihp-sg13g2/mdt_mul_study/base
MUL_JOBS     ?= 4
MUL_VARIANTS  = default booth booth_plain wrap_hc wrap_ks wrap_sk wrap_bk \
                booth_wrap_hc booth_wrap_ks booth_wrap_sk booth_wrap_bk abc_area

# Booth keeps the flow's default carry-lookahead map beside it
MUL_BOOTH = "SYNTH_OPERATIONS_ARGS=-booth -extra-map $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v"
MUL_WRAP  = SYNTH_WRAPPED_OPERATORS=1 SYNTH_WRAPPED_ADDERS=

MUL_SET_default       =
MUL_SET_booth         = $(MUL_BOOTH)
MUL_SET_booth_plain   = SYNTH_OPERATIONS_ARGS=-booth
MUL_SET_wrap_hc       = $(MUL_WRAP)HAN_CARLSON
MUL_SET_wrap_ks       = $(MUL_WRAP)KOGGE_STONE
MUL_SET_wrap_sk       = $(MUL_WRAP)SKLANSKY
MUL_SET_wrap_bk       = $(MUL_WRAP)BRENT_KUNG
MUL_SET_booth_wrap_hc = $(MUL_BOOTH) $(MUL_WRAP)HAN_CARLSON
MUL_SET_booth_wrap_ks = $(MUL_BOOTH) $(MUL_WRAP)KOGGE_STONE
MUL_SET_booth_wrap_sk = $(MUL_BOOTH) $(MUL_WRAP)SKLANSKY
MUL_SET_booth_wrap_bk = $(MUL_BOOTH) $(MUL_WRAP)BRENT_KUNG
MUL_SET_abc_area      = ABC_AREA=1

.PHONY: mul-study $(addprefix mul-study-,$(MUL_VARIANTS))

mul-study:
	@$(MAKE) --no-print-directory -j $(MUL_JOBS) $(addprefix mul-study-,$(MUL_VARIANTS))
	@python3 syn/syn_report.py mul $(MUL_DIR) $(MUL_VARIANTS) --stat $(MUL_REPORTS)/synth_stat.txt \
	  --corners $(STA_CORNERS)

# Synthesis step only, the database step of the wrapped variants needs a
# hierarchical layout flow
$(addprefix mul-study-,$(MUL_VARIANTS)): mul-study-%:
	@rm -rf $(MUL_DIR)/$* && mkdir -p $(MUL_DIR)/$*/sta
	@echo "MUL $* synth $(MUL_SET_$*)"
	@cd $(MUL_DIR)/$* && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/mul/config.mk MDT_ROOT=$(CURDIR) $(MUL_SET_$*) \
	  $(MUL_RESULTS)/1_2_yosys.v > synth.log 2>&1 || \
	  { tail -20 $(MUL_DIR)/$*/synth.log; echo "MUL FAIL $* synth"; exit 1; }
	@for corner in $(STA_CORNERS); do \
	  STA_TOP=mdt_mul_study STA_NETLIST=$(MUL_DIR)/$*/$(MUL_RESULTS)/1_2_yosys.v \
	  STA_SDC=$(CURDIR)/syn/mul/mdt_mul_study.sdc STA_CORNER=$$corner \
	  STA_OUT=$(MUL_DIR)/$*/sta STA_MARGIN=$(STA_MARGIN) \
	    sta -no_init -no_splash -exit syn/sta.tcl > $(MUL_DIR)/$*/sta/$$corner.log 2>&1; \
	  grep -q "^STA $$corner done" $(MUL_DIR)/$*/sta/$$corner.log || \
	    { tail -20 $(MUL_DIR)/$*/sta/$$corner.log; echo "MUL FAIL $* sta $$corner"; exit 1; }; \
	done
	@echo "MUL $* done"

# ----------------------------------------------------------------------------
# Rename proof (outside CI)
# ----------------------------------------------------------------------------
# Each module of MODULES is proved equivalent to its text at commit BASE,
# with its submodules as blackboxes, at every parameter set of its
# instances in mdt_top and in the layout runs of pnr.mk and config.mk.
.PHONY: equiv-names

equiv-names:
	@test -n "$(BASE)" || { echo "EQUIV FAIL BASE=<commit> not given"; exit 1; }
	@test -n "$(MODULES)" || { echo "EQUIV FAIL MODULES=\"...\" not given"; exit 1; }
	@python3 syn/equiv_names.py --base $(BASE) --work $(BUILD)/equiv_names \
	  --units "$(PNR_UNITS)" $(MODULES)
