# ============================================================================
# gls.mk : gate-level simulation of the synthesized netlist
# ============================================================================

# The project Makefile sets these after its includes; rule lines here need
# them at parse time
FLOW_DIR       ?= $(or $(TMPDIR),$(abspath $(BUILD)))/mdt_flow
GLS_RTL        := $(shell sed -e 's/\#.*//' rtl/mdt_top.f)

GLS_DIR         = $(BUILD)/gls
GLS_MAX_BINS   ?= 2048
GLS_FLOW_DIR   ?= $(abspath $(GLS_DIR))/flow
GLS_SYNTH_OUT   = $(GLS_FLOW_DIR)/results/ihp-sg13g2/mdt_top/base/1_2_yosys.v
ifeq ($(GLS_MAX_BINS),2048)
GLS_NETLIST    ?= $(FLOW_DIR)/results/ihp-sg13g2/mdt_top/base/1_2_yosys.v
else
GLS_NETLIST    ?= $(GLS_SYNTH_OUT)
endif
GLS_STAT       ?= $(abspath $(dir $(GLS_NETLIST))/../../../../reports/ihp-sg13g2/mdt_top/base/synth_stat.txt)
GLS_SYNTH_CORES ?= 2
GLS_FRAME_SIM  ?= icarus
GLS_TIMEOUT    ?= 7200
GLS_SEED       ?= 1
IVERILOG       ?= iverilog
VVP            ?= vvp

STDCELL_DIR    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
STDCELL_V      := $(STDCELL_DIR)/verilog/sg13g2_stdcell.v $(STDCELL_DIR)/verilog/sg13g2_udp.v
STDCELL_LIB    := $(STDCELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
GLS_SRAM_CORE   = $(SRAM_VDIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                  $(SRAM_VDIR)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
GLS_SRAM_V      = $(filter-out $(GLS_SRAM_CORE),$(wildcard $(SRAM_VDIR)/RM_IHPSG13_*_bm_bist.v)) \
                  $(GLS_SRAM_CORE)

GLS_TB         := dv/gls/tb_mdt_gls.sv
GLS_TB_DEPS     = $(wildcard dv/gls/*.svh)
GLS_MODEL_SRCS := dv/common/mdt_dv_pkg.sv dv/common/mdt_tdc_bfm.sv dv/common/mdt_laser_bfm.sv \
                  dv/common/mdt_tdc_contract_chk.sv dv/common/mdt_apb_bfm.sv \
                  dv/common/mdt_axi_mem.sv dv/model/mdt_ref_model.sv
GLS_VL_FLAGS    = --binary --timing -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique --timescale 1ns/1ps \
                  -I$(RTL_INC) -Idv/common -Idv/model -Idv/gls -CFLAGS -O1 \
                  -DMDT_GLS_MODEL -DMDT_GLS_MAX_BINS=$(GLS_MAX_BINS)

# Both simulators read the SRAM views in their functional form, because the
# timing form needs the specify blocks that both drop.
GLS_IV_FLAGS    = -g2012 -gno-specify -DFUNCTIONAL -DMDT_GLS_MAX_BINS=$(GLS_MAX_BINS) \
                  -DMDT_GLS_INIT -I$(RTL_INC) -Idv/gls -I$(GLS_DIR) -s tb_mdt_gls

# Verdict of one run: exit status, a final GLS PASS and no GLS FAIL
gls_verdict = rc=$$?; grep -h '^GLS \|CHECK PASS\|NOT CHECKED\|^frame ' $(1) | grep -v '^GLS netlist'; \
  if [ $$rc -ne 0 ] || ! grep -q '^GLS PASS' $(1) || grep -q '^GLS FAIL' $(1); then \
    echo "GLS FAIL $(2) (log $(1))"; exit 1; fi

.PHONY: gls gls-netlist gls-cells gls-expect gls-reset gls-frames gls-frames-icarus gls-frames-verilator

# ----------------------------------------------------------------------------
# Netlist: the shipped top from make synth, or a reduced top synthesized here
# ----------------------------------------------------------------------------
# The shipped top takes over half an hour to synthesize, so its netlist is
# made by make synth when missing and is otherwise taken as it is.
ifneq ($(GLS_NETLIST),$(GLS_SYNTH_OUT))
$(GLS_NETLIST):
	@echo "GLS no netlist at $(GLS_NETLIST), running make synth"
	@mkdir -p $(GLS_DIR)
	@$(MAKE) --no-print-directory synth > $(GLS_DIR)/synth.log 2>&1 \
	  || { tail -30 $(GLS_DIR)/synth.log; echo "GLS FAIL synthesis"; exit 1; }
endif

$(GLS_SYNTH_OUT): rtl/mdt_top.f $(GLS_RTL) $(wildcard $(RTL_INC)/*.vh) syn/config.mk
	@rm -rf $(GLS_FLOW_DIR) && mkdir -p $(GLS_FLOW_DIR)
	@echo "GLS synthesis of mdt_top with MAX_BINS $(GLS_MAX_BINS) into $(GLS_FLOW_DIR)"
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory synth FLOW_DIR=$(GLS_FLOW_DIR) \
	    VERILOG_TOP_PARAMS="MAX_BINS $(GLS_MAX_BINS)" NUM_CORES=$(GLS_SYNTH_CORES) \
	    > $(GLS_FLOW_DIR)/synth.log 2>&1 || { tail -30 $(GLS_FLOW_DIR)/synth.log; \
	    echo "GLS FAIL synthesis"; exit 1; }; \
	  echo "GLS TIME synthesis $$(( $$(date +%s) - start )) s"

$(GLS_DIR)/netlist.v: $(GLS_NETLIST) dv/gls/gls_netlist.py
	@mkdir -p $(GLS_DIR)
	@python3 dv/gls/gls_netlist.py $(GLS_NETLIST) $@.tmp mdt_top MAX_BINS=$(GLS_MAX_BINS) \
	  && mv $@.tmp $@

gls-netlist: $(GLS_DIR)/netlist.v
	@echo "GLS netlist $(GLS_NETLIST), MAX_BINS $(GLS_MAX_BINS)"
	@newer=$$(find $(GLS_RTL) $(RTL_INC) -newer $(GLS_NETLIST) | head -3); \
	  if [ -n "$$newer" ]; then echo "GLS WARNING RTL newer than the netlist: $$newer"; fi
	@if [ -f $(GLS_STAT) ]; then \
	  grep 'cells$$' $(GLS_STAT) | tail -1 | \
	    awk '{print "GLS netlist cells " $$1 ", SRAM macros included"}'; \
	else echo "GLS netlist cells unknown: no $(GLS_STAT)"; fi

# ----------------------------------------------------------------------------
# Cell models for Verilator, from Liberty (the kit's models use UDPs)
# ----------------------------------------------------------------------------
$(GLS_DIR)/cells_vl.v: dv/gls/gls_cells.tcl $(STDCELL_LIB)
	@mkdir -p $(GLS_DIR)
	@GLS_CELL_LIB=$(STDCELL_LIB) GLS_CELL_OUT=$@.tmp \
	  $(YOSYS) -q -l $(GLS_DIR)/cells_vl.log -c dv/gls/gls_cells.tcl > /dev/null 2>&1 \
	  && mv $@.tmp $@ || { tail -20 $(GLS_DIR)/cells_vl.log; echo "GLS FAIL cell models"; exit 1; }

# Every Liberty model against the kit's model of the same cell, in Icarus
gls-cells: $(GLS_DIR)/cells_vl.v dv/gls/gls_cell_check.py
	@mkdir -p $(GLS_DIR)/cells
	@python3 dv/gls/gls_cell_check.py $(GLS_DIR)/cells_vl.v $(GLS_DIR)/cells
	@$(IVERILOG) -g2012 -gno-specify -o $(GLS_DIR)/cells/tb.vvp $(GLS_DIR)/cells/tb_cells.v \
	  $(GLS_DIR)/cells/lib_cells.v $(STDCELL_V) > $(GLS_DIR)/cells/build.log 2>&1 \
	  || { grep -m20 error $(GLS_DIR)/cells/build.log; echo "GLS FAIL cell check build"; exit 1; }
	@$(VVP) -n $(GLS_DIR)/cells/tb.vvp > $(GLS_DIR)/cells/run.log 2>&1; \
	  grep '^CELL' $(GLS_DIR)/cells/run.log; \
	  grep -q '^CELLS PASS' $(GLS_DIR)/cells/run.log || { echo "GLS FAIL cell models"; exit 1; }

# ----------------------------------------------------------------------------
# Expected records: the reference model beside the RTL at the same MAX_BINS
# ----------------------------------------------------------------------------
$(GLS_DIR)/rtl/Vtb_mdt_gls: $(GLS_RTL) $(wildcard $(RTL_INC)/*.vh) $(GLS_TB) $(GLS_TB_DEPS) \
                            $(GLS_MODEL_SRCS)
	@mkdir -p $(GLS_DIR)/rtl
	@$(VERILATOR) $(GLS_VL_FLAGS) -DMDT_RAM_MODEL --top-module tb_mdt_gls \
	  -Mdir $(GLS_DIR)/rtl/obj -o ../Vtb_mdt_gls $(GLS_MODEL_SRCS) $(GLS_RTL) $(GLS_TB) \
	  > $(GLS_DIR)/rtl/build.log 2>&1 || { tail -40 $(GLS_DIR)/rtl/build.log; \
	  echo "GLS FAIL RTL bench build"; exit 1; }

$(GLS_DIR)/expect.txt: $(GLS_DIR)/rtl/Vtb_mdt_gls
	@cd $(GLS_DIR)/rtl && ./Vtb_mdt_gls +verilator+rand+reset+2 +gls_check=all \
	  +gls_expect_out=../expect.tmp > run.log 2>&1; \
	  $(call gls_verdict,run.log,RTL run with the reference model)
	@mv $(GLS_DIR)/expect.tmp $@

gls-expect: $(GLS_DIR)/expect.txt

# ----------------------------------------------------------------------------
# Icarus on the netlist with the kit's cell models
# ----------------------------------------------------------------------------
# Flops without reset and SRAM words, for the random start of the frames run
$(GLS_DIR)/gls_init.svh: $(GLS_NETLIST) dv/gls/gls_init.py
	@mkdir -p $(GLS_DIR)
	@python3 dv/gls/gls_init.py $(GLS_NETLIST) $@.tmp mdt_top tb_mdt_gls.u_dut && mv $@.tmp $@

$(GLS_DIR)/iv/tb.vvp: $(GLS_DIR)/netlist.v $(GLS_DIR)/gls_init.svh $(GLS_TB) $(GLS_TB_DEPS)
	@mkdir -p $(GLS_DIR)/iv
	@start=$$(date +%s); \
	  $(IVERILOG) $(GLS_IV_FLAGS) -o $@ $(GLS_TB) $(GLS_DIR)/netlist.v \
	  $(addprefix -l ,$(STDCELL_V) $(GLS_SRAM_V)) > $(GLS_DIR)/iv/build.log 2>&1; \
	  rc=$$?; if [ $$rc -ne 0 ] || grep -q 'error' $(GLS_DIR)/iv/build.log; then \
	    grep -v 'sorry: ifnone\|Timing checks' $(GLS_DIR)/iv/build.log | tail -20; \
	    rm -f $@; echo "GLS FAIL Icarus build"; exit 1; fi; \
	  echo "GLS TIME Icarus build $$(( $$(date +%s) - start )) s"

# Reset from X: no random start values, every flop and RAM word starts X
gls-reset: gls-netlist $(GLS_DIR)/iv/tb.vvp
	@start=$$(date +%s); \
	  cd $(GLS_DIR)/iv && timeout $(GLS_TIMEOUT) $(VVP) -n tb.vvp +gls_check=reset \
	    > reset.log 2>&1; \
	  $(call gls_verdict,reset.log,reset from X in Icarus); \
	  echo "GLS TIME reset, Icarus $$(( $$(date +%s) - start )) s"

gls-frames-icarus: gls-netlist $(GLS_DIR)/iv/tb.vvp $(GLS_DIR)/expect.txt
	@start=$$(date +%s); \
	  cd $(GLS_DIR)/iv && timeout $(GLS_TIMEOUT) $(VVP) -n tb.vvp +gls_check=all \
	    +gls_seed=$(GLS_SEED) +gls_expect=../expect.txt > frames.log 2>&1; \
	  $(call gls_verdict,frames.log,PULSE and CODED frames in Icarus); \
	  echo "GLS TIME frames, Icarus $$(( $$(date +%s) - start )) s"

# ----------------------------------------------------------------------------
# Verilator on the netlist, with the reference model in the testbench
# ----------------------------------------------------------------------------
$(GLS_DIR)/vl/Vtb_mdt_gls: $(GLS_DIR)/netlist.v $(GLS_DIR)/cells_vl.v $(GLS_TB) $(GLS_TB_DEPS) \
                           $(GLS_MODEL_SRCS)
	@mkdir -p $(GLS_DIR)/vl
	@start=$$(date +%s); \
	  $(VERILATOR) $(GLS_VL_FLAGS) -DFUNCTIONAL --top-module tb_mdt_gls \
	    -Mdir $(GLS_DIR)/vl/obj -o ../Vtb_mdt_gls $(GLS_MODEL_SRCS) $(GLS_DIR)/cells_vl.v \
	    $(GLS_DIR)/netlist.v $(addprefix -v ,$(GLS_SRAM_V)) $(GLS_TB) \
	    > $(GLS_DIR)/vl/build.log 2>&1 || { tail -40 $(GLS_DIR)/vl/build.log; \
	    echo "GLS FAIL Verilator build"; exit 1; }; \
	  echo "GLS TIME Verilator build $$(( $$(date +%s) - start )) s"

gls-frames-verilator: gls-netlist gls-cells $(GLS_DIR)/vl/Vtb_mdt_gls
	@start=$$(date +%s); \
	  cd $(GLS_DIR)/vl && timeout $(GLS_TIMEOUT) ./Vtb_mdt_gls +verilator+rand+reset+2 \
	    +gls_check=all > frames.log 2>&1; \
	  $(call gls_verdict,frames.log,PULSE and CODED frames in Verilator); \
	  echo "GLS TIME frames, Verilator $$(( $$(date +%s) - start )) s"

gls-frames: gls-frames-$(GLS_FRAME_SIM)

# ----------------------------------------------------------------------------
# Both checks, each with its verdict
# ----------------------------------------------------------------------------
gls:
	@start=$$(date +%s); pass=0; fail=0; \
	  if $(MAKE) --no-print-directory gls-reset; then pass=$$((pass + 1)); \
	    echo "PASS  gls.reset"; else fail=$$((fail + 1)); echo "FAIL  gls.reset"; fi; \
	  if $(MAKE) --no-print-directory gls-frames; then pass=$$((pass + 1)); \
	    echo "PASS  gls.frames"; else fail=$$((fail + 1)); echo "FAIL  gls.frames"; fi; \
	  echo "GLS TIME total $$(( $$(date +%s) - start )) s"; \
	  echo "gls: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]
