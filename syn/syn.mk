# ============================================================================
# syn.mk : synthesis reports and pre-placement timing
# ============================================================================

FLOW_BASE     = $(FLOW_DIR)/results/ihp-sg13g2/mdt_top/base
FLOW_REPORTS  = $(FLOW_DIR)/reports/ihp-sg13g2/mdt_top/base
STA_NETLIST  ?= $(FLOW_BASE)/1_2_yosys.v
STA_CORNERS  ?= slow fast
STA_DIR       = $(BUILD)/sta
STA_MARGIN   ?= 3.0
SRAM_TYP_LIBS = $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_typ_1p20V_25C.lib)

.PHONY: synth-report sta

# Area per unit from the hierarchical stat of the last flow run
synth-report:
	@python3 syn/syn_report.py area $(FLOW_REPORTS)/synth_stat.txt $(SRAM_TYP_LIBS)

# OpenSTA at both corners on the synthesized netlist, ideal clocks
sta:
	@test -f $(STA_NETLIST) || { echo "STA FAIL missing netlist $(STA_NETLIST)"; exit 1; }
	@rm -rf $(STA_DIR) && mkdir -p $(STA_DIR)
	@for corner in $(STA_CORNERS); do \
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
	  if [ $$rc -ne 0 ]; then echo "STA FAIL report"; exit 1; else echo "STA DONE"; fi
