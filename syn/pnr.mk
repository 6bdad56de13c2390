# ============================================================================
# pnr.mk : layout of the units, one flow run each
# ============================================================================

PNR_UNITS ?= mdt_seq mdt_reg mdt_wr mdt_sch mdt_xsp mdt_hst mdt_pil mdt_tdc \
             mdt_fir mdt_pk $(PNR_SDF_BLOCKS)
PNR_DIR   ?= $(FLOW_DIR)/pnr
PNR_CORES ?= 4

# The transforms are laid out as blocks at 2,048 points, smallest first.
# PNR_UNITS='$(PNR_SDF_BLOCKS)' runs the blocks alone.
PNR_SDF_BLOCKS = sdf_fiv_ctl sdf_ffw_ctl sdf_ffw_bf9 sdf_ffw_bf10 sdf_fiv_bf10 sdf_ffw_bf6 \
                 sdf_fiv_bf6 sdf_plan sdf_ffw_tw3 sdf_ffw_tw4 sdf_fiv_tw3 sdf_fiv_tw4

.PHONY: pnr pnr-report

# Flow run of the unit in $$unit, in its own folder
PNR_FLOW = cd $(PNR_DIR)/$$unit && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk MDT_ROOT=$(CURDIR) MDT_UNIT=$$unit \
           NUM_CORES=$(PNR_CORES)

PNR_DRY_RUN = for unit in $(PNR_UNITS); do \
                echo "mkdir -p $(PNR_DIR)/$$unit"; \
                echo "( $(PNR_FLOW) ) > $(PNR_DIR)/$$unit/flow.log 2>&1"; \
              done

# Units run one after another, each in its own flow folder. A failed unit
# does not stop the next one, but fails the target at the end.
define PNR_RUN
failed=""; \
for unit in $(PNR_UNITS); do \
  mkdir -p $(PNR_DIR)/$$unit; \
  echo "PNR $$unit start $$(date -u +%H:%M)"; \
  ( $(PNR_FLOW) ) > $(PNR_DIR)/$$unit/flow.log 2>&1; \
  if [ $$? -eq 0 ]; then echo "PNR $$unit done $$(date -u +%H:%M)"; \
  else echo "PNR $$unit FAIL, see $(PNR_DIR)/$$unit/flow.log"; failed="$$failed $$unit"; fi; \
done; \
if [ -n "$$failed" ]; then echo "PNR FAIL$$failed"; exit 1; else echo "PNR DONE"; fi
endef

# The flow's make is started by the shell loop, which make -n would run
# like any recipe that names $(MAKE), so a dry run only prints the commands.
pnr:
	+@$(if $(DRY_RUN),$(PNR_DRY_RUN),$(PNR_RUN))

# Figures of every run, read from the flow's own reports
pnr-report:
	@python3 syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS)
