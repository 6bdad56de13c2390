# ============================================================================
# Makefile : lint, test, elab and flow targets
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= $(shell nproc)
SEED       ?= 1
VL_EXTRA_FLAGS ?=

RTL_INC    := rtl/include
COMMON_RTL := rtl/common/mdt_rst_sync.v rtl/common/mdt_rst_stage.v rtl/common/mdt_ram_sp.v \
              rtl/common/mdt_ram_2p.v rtl/common/mdt_ram_sp_macro.v \
              rtl/common/mdt_ram_2p_macro.v \
              rtl/common/mdt_fifo.v rtl/common/mdt_mul2.v \
              $(wildcard rtl/common/mdt_div.v)
COMMON_CHK := dv/checkers/mdt_fifo_chk.sv dv/checkers/mdt_ram_chk.sv

# Verilator writes the C++ and a make file; the C++ is compiled by a
# recursive make, so that one -j limit holds for every bench built at once.
# Start-up code (constructors, coverage set-up) is compiled without
# optimization because it runs once and is the slowest to compile.
VL_BUILD_FLAGS := --main --exe --timing --assert -j $(JOBS) --output-groups 0 \
                  -Wno-fatal -Wno-lint \
                  -Wno-style --x-assign unique --x-initial unique \
                  -DMDT_RAM_MODEL -I$(RTL_INC) -Idv/common -Idv/model \
                  -Idv/checkers $(VL_EXTRA_FLAGS)
VL_OPT         := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_RUN_FLAGS   := +verilator+rand+reset+2

# Compiler cache, kept in the build folder so that an empty HOME works
# (VL_OBJCACHE= builds without it). Paths in the tree are hashed relative
# to the object folder, so that a mutant's copy of the tree hits the
# objects of the original wherever its C++ is unchanged.
VL_OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)

# Recipes that run a make or a script with + only print under make -n
DRY_RUN := $(findstring n,$(firstword -$(MAKEFLAGS)))

# Without a job server from the caller, each make below gets -j JOBS
MAKE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

# Benches whose testbench processes (initial blocks with timing) are
# compiled as start-up code at -O0. GCC needs from several minutes to
# over a quarter of an hour at -O1 for one of their processes, which is
# longer than the time it saves in their cases. The design's evaluation
# code stays at -O1.
TB_O0_BENCHES := top tdc pk

# Compile of a Verilated bench in $(1)/obj with prefix $(2); with $(3) set,
# every class whose C++ holds a testbench process moves to the start-up list
define VL_COMPILE
cd $(1)/obj && \
  classes() { awk -v list=VM_CLASSES_$$1 '$$1 == list { on = 1; next } /^VM_/ { on = 0 } on && /^  [A-Za-z]/ { print $$1 }' $(2)_classes.mk; }; \
  fast=""; slow="$$(classes SLOW | tr '\n' ' ')"; \
  for class in $$(classes FAST); do \
    if [ -n "$(3)" ] && grep -q '^VlCoroutine' $$class.cpp; then slow="$$slow $$class"; else fast="$$fast $$class"; fi; \
  done; \
  $(MAKE) --no-print-directory $(MAKE_JOBS) -f $(2).mk $(VL_OPT) \
    OBJCACHE="$(VL_OBJCACHE)" VM_CLASSES_FAST="$$fast" VM_CLASSES_SLOW="$$slow"
endef

BENCHES :=
TESTS   :=
KNOWN_FAILURES := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

.DEFAULT_GOAL := all

-include $(wildcard dv/unit/*/unit.mk)
-include dv/top/top.mk
-include dv/model/unit.mk
-include dv/cover/cover.mk
-include syn/syn.mk
-include syn/pnr.mk
-include dv/gls/gls.mk

.PHONY: all lint test elab check mutants benches clean help list

all: lint test elab

help:
	@echo "make lint | elab | test | check | check-seeds | list"
	@echo "make test-<bench> | bench-<bench> | run-<bench>.<case>"
	@echo "make coverage | coverage-report | mutants | sdf-sqnr | sqnr-templates | top-latency | chain-bound"
	@echo "make formal | formal-hst | formal-sch | formal-pil"
	@echo "make antecedents (enabling cycles of the checker assertions, outside CI)"
	@echo "make synth | synth-report | sta | mul-study | pnr | pnr-report (outside CI)"
	@echo "make equiv-names BASE=<commit> MODULES=\"...\" (rename proof, outside CI)"
	@echo "make gls | gls-netlist | gls-cells | gls-expect | gls-reset | gls-frames (outside CI)"
	@echo "make ram-check (SRAM wrappers against the PDK macro models, in make check)"
	@echo "make sta-selftest (timing checks of make sta on small netlists, in make check)"
	@echo "benches: $(BENCHES)"


# Enabling cycles of every checker assertion over the unit benches, by hand
# (outside make check). The allowed rows are the checks that no unit bench
# elaborates, and those of the two checkers bound to mdt_top, which only the
# top-level bench binds (Verification Plan, section 8.6).
ANTECEDENT_BENCHES ?= wr reg reg512 pk pk_arith sch hst hst512 seq tdc fir pil sdf sdf256 sdf512 lvm
ANTECEDENT_TOP_ONLY := $(addprefix mdt_apb_chk.sv:mdt_apb_chk.,a_enable_with_select \
                         a_setup_then_access a_access_after_setup a_enable_drops_after_done \
                         a_stable_into_access a_stable_while_waiting a_read_strobes_low \
                         a_slverr_with_ready a_ready_known a_rdata_known a_ready_low_in_reset \
                         a_no_wait_outside_reset) \
                       $(addprefix mdt_top_chk.sv:mdt_top_chk.,a_wr_busy_under_sch a_ring_write_idle)
ANTECEDENT_ALLOW   ?= mdt_wr_chk.sv:mdt_wr_chk.a_frame_kept \
                      mdt_ram_chk.sv:mdt_ram_2p_chk.a_wr_addr_range \
                      mdt_ram_chk.sv:mdt_ram_2p_chk.a_rd_addr_range \
                      mdt_ram_chk.sv:mdt_ram_sp_chk.a_addr_range \
                      $(ANTECEDENT_TOP_ONLY)

.PHONY: antecedents
antecedents:
	python3 dv/checkers/antecedents.py $(BUILD)/antecedents $(ANTECEDENT_BENCHES) \
	  $(addprefix --allow ,$(ANTECEDENT_ALLOW))

list:
	@for t in $(TESTS); do echo $$t; done

# ----------------------------------------------------------------------------
# Lint and elaboration of the shipped build
# ----------------------------------------------------------------------------
TOP_F    := rtl/mdt_top.f
TOP_SRCS  = $(shell sed -e 's/\#.*//' $(TOP_F))

SRAM_VDIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_LIBS  = $(addprefix -v ,$(wildcard $(SRAM_VDIR)/RM_IHPSG13_*_bm_bist.v) \
             $(SRAM_VDIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
             $(SRAM_VDIR)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v)

# Simulation build (behavioural RAMs) under Verilator and slang, synthesis
# build (IHP SG13G2 macro views) under slang
lint: $(TOP_F)
	@mkdir -p $(BUILD)/lint
	@$(VERILATOR) --lint-only -Wall -DMDT_RAM_MODEL -I$(RTL_INC) --top-module mdt_top \
	  rtl/lint_waivers.vlt $(TOP_SRCS) > $(BUILD)/lint/verilator.log 2>&1; \
	  rc=$$?; cat $(BUILD)/lint/verilator.log; \
	  if [ $$rc -ne 0 ] || grep -q '^%' $(BUILD)/lint/verilator.log; then \
	    echo "LINT FAIL verilator simulation build"; exit 1; \
	  else echo "LINT PASS verilator simulation build"; fi
	@$(SLANG) -I$(RTL_INC) -DMDT_RAM_MODEL --top mdt_top $(TOP_SRCS) \
	  > $(BUILD)/lint/slang_sim.log 2>&1; \
	  rc=$$?; cat $(BUILD)/lint/slang_sim.log; \
	  if [ $$rc -ne 0 ] || ! grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/slang_sim.log; then \
	    echo "LINT FAIL slang simulation build"; exit 1; \
	  else echo "LINT PASS slang simulation build"; fi
	@test -d "$(SRAM_VDIR)" || { echo "LINT FAIL slang synthesis build: no SRAM views under PDK_ROOT"; exit 1; }
	@$(SLANG) -I$(RTL_INC) --top mdt_top $(TOP_SRCS) $(SRAM_LIBS) \
	  > $(BUILD)/lint/slang_syn.log 2>&1; \
	  rc=$$?; cat $(BUILD)/lint/slang_syn.log; \
	  if [ $$rc -ne 0 ] || ! grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/slang_syn.log; then \
	    echo "LINT FAIL slang synthesis build"; exit 1; \
	  else echo "LINT PASS slang synthesis build"; fi

elab: $(TOP_F)
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl > /dev/null 2>&1; \
	  rc=$$?; tail -20 $(BUILD)/elab/yosys.log; \
	  if [ $$rc -ne 0 ] || ! grep -q 'ELAB CLEAN' $(BUILD)/elab/yosys.log; then \
	    echo "ELAB FAIL"; exit 1; else echo "ELAB PASS"; fi

# ----------------------------------------------------------------------------
# Benches: one Verilator build each
# ----------------------------------------------------------------------------
define BENCH_RULES
$(BUILD)/$(1)/V$$($(1)_TOP): $$($(1)_SRCS) $$(wildcard $(RTL_INC)/*.vh) $$($(1)_DEPS)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VL_BUILD_FLAGS) $$($(1)_FLAGS) --top-module $$($(1)_TOP) \
	  -Mdir $(BUILD)/$(1)/obj -o ../V$$($(1)_TOP) $(COMMON_CHK) $$($(1)_SRCS) \
	  > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
	+@$(if $(DRY_RUN),echo "compile of V$$($(1)_TOP) in $(BUILD)/$(1)/obj",( $$(call VL_COMPILE,$(BUILD)/$(1),V$$($(1)_TOP),$(filter $(1),$(TB_O0_BENCHES))) ) \
	  >> $(BUILD)/$(1)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/$(1)/build.log; exit 1))

bench-$(1): $(BUILD)/$(1)/V$$($(1)_TOP)

test-$(1): bench-$(1)
	@scripts/run_tests.sh $(BUILD) "$(KNOWN_FAILURES)" $$(filter $(1).%,$$(TEST_LIST))
endef

$(foreach b,$(BENCHES),$(eval $(call BENCH_RULES,$(b))))

bench_of = $(firstword $(subst ., ,$(1)))

run-%:
	@$(MAKE) --no-print-directory bench-$(call bench_of,$*)
	@scripts/run_tests.sh $(BUILD) "$(KNOWN_FAILURES)" $*

# Each case runs as soon as its bench is built, the longest first. A case
# of EXTRA_SEED_CASES also runs with EXTRA_SEEDS.
.SECONDEXPANSION:
case-%: bench-$$(call bench_of,$$*)
	@$(if $(filter $*,$(EXTRA_SEED_CASES)),SEEDS="$(or $(SEEDS),$(SEED)) $(EXTRA_SEEDS)") \
	  scripts/run_tests.sh --no-tally $(BUILD) "$(KNOWN_FAILURES)" $* || true

# Seeds of make check: seed 1 for every case, and seed 2 as well for the
# CODED top-level cases. make check-seeds runs seed 2 of every other case.
CHECK_SEEDS       := 1
CHECK_EXTRA_SEEDS := 2
CODED_TOP_CASES    = $(filter top.coded_% top.%_coded,$(TESTS))
SEED_CASES         = $(filter-out $(CODED_TOP_CASES),$(TESTS))

# Cases of make test and make test-<bench>, every case unless given
TEST_LIST ?= $(TESTS)

# Top-level cases by their estimated time in the instrumented run of make
# check, longest first, so that no long case starts at the end. Both seeds
# of a CODED case run in one job and count together. A case missing here
# runs after them.
TOP_BY_TIME = top.coded_mixed_2048 top.long_random top.coded_stop_2048 \
              top.regs_map top.saturate_coded top.count_saturate \
              top.coded_512 top.pulse_first_512 top.coded_2048 \
              top.coded_zs_512_multi top.coded_zs_256_multi \
              top.coded_auto_512_first top.pulse_first_2048 \
              top.coded_auto_256_multi top.mode_switch \
              top.coded_zs_256_first top.coded_zs_2048_first \
              top.coded_zs_2048_multi top.coded_zs_512_first \
              top.coded_auto_2048_first top.meet_prepare_first \
              top.pulse_multi_512 top.coded_zs_1024_multi \
              top.coded_zs_1024_first top.coded_mask_2048_multi \
              top.coded_auto_1024_graded top.pileup top.regs_back_to_back \
              top.coded_switch_512 top.pulse_first_2048_floor_off \
              top.pulse_multi_2048 top.stat_saturate \
              top.ring_write_frame_end top.meet_response \
              top.coded_auto_1024_multi top.dark_last_2048 \
              top.meet_template top.meet_prepare_next top.foreign_late_2048 \
              top.tdc_distinct_rate top.reset_mid top.coded_mask_1024_first \
              top.rate_burst top.coded_short top.tpl_one_channel_a \
              top.tpl_one_channel_b top.coded_first_used_512 \
              top.tpl_busy_1024 top.foreign_late_512 \
              top.coded_mask_512_multi top.coded_mask_256_first \
              top.frame_wrap top.ring_full top.stop_run_period \
              top.axi_stall_long top.dark_tail_512 top.ring_base_4k \
              top.chen_silent top.dark_last_512 top.corners_first \
              top.corners_multi top.tdc_overflow top.stop top.tdc_lost_last \
              top.no_template top.tpl_signext top.reset_traffic \
              top.axi_error top.axi_decerr top.axi_exokay \
              top.reset_first_cycle top.regs_spec top.ring_min \
              top.shot_timeout top.reset_alone top.irq_causes \
              top.shot_id_wrap top.regs_limits
SLOW_CASES = $(TOP_BY_TIME) $(filter-out $(TOP_BY_TIME),$(filter top.%,$(TESTS))) \
             pk.random_sep pil.sweep pk.float dvself.float_model
CASE_ORDER = $(filter $(TEST_LIST),$(SLOW_CASES)) $(filter-out $(SLOW_CASES),$(TEST_LIST))

test:
	@rm -rf $(BUILD)/results
	+@$(MAKE) --no-print-directory $(MAKE_JOBS) -k $(addprefix case-,$(CASE_ORDER)); \
	  $(if $(DRY_RUN),echo scripts/run_tests.sh --tally $(BUILD) ...,scripts/run_tests.sh --tally $(BUILD) $(TEST_LIST))

check:
	@BUILD=$(BUILD) scripts/check_all.sh

# Seed 2 of the cases that make check runs with seed 1 alone, outside CI
# and before every landing that changes RTL
.PHONY: check-seeds
check-seeds:
	+@$(MAKE) --no-print-directory SEEDS=2 EXTRA_SEED_CASES= TEST_LIST="$(SEED_CASES)" test

mutants:
	+@$(if $(DRY_RUN),echo "scripts/mutants.sh run $(BUILD)",scripts/mutants.sh run $(BUILD))

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
formal-sch:
	cd dv/formal/sch && for t in bmc prove cover; do \
	  sby -f -d $(abspath $(BUILD))/formal/sch_$$t mdt_sch_own.sby $$t || exit 1; done

formal-hst:
	cd dv/formal/hst && for t in prove cover; do \
	  sby -f -d $(abspath $(BUILD))/formal/hst_$$t mdt_hst_merge.sby $$t || exit 1; done

formal: formal-hst formal-sch formal-pil

# ----------------------------------------------------------------------------
# Flow (outside CI)
# ----------------------------------------------------------------------------
FLOW_DIR ?= $(or $(TMPDIR),$(abspath $(BUILD)))/mdt_flow

synth: $(TOP_F)
	mkdir -p $(FLOW_DIR)
	cd $(FLOW_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk MDT_ROOT=$(CURDIR) synth

clean:
	rm -rf $(BUILD)
