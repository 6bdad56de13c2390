# ============================================================================
# unit.mk : lane model self-test and lane against model
# ============================================================================

BENCHES       += lmodel
lmodel_TOP    := tb_lane_model
lmodel_SRCS   := dv/model/mdt_lane_model_pkg.sv dv/model/tb_lane_model.sv
# The bench's large tasks compile for many minutes at -O1
lmodel_FLAGS  := -CFLAGS -O0 -DMDT_DV_ROOT=\"$(CURDIR)\"
lmodel_DEPS   := dv/model/mdt_lane_model_hist.svh

TESTS += lmodel.coates lmodel.pil lmodel.fir lmodel.ffw lmodel.sqnr lmodel.peak_rules \
         lmodel.peak_pulse lmodel.peak_coded lmodel.lowcount lmodel.snapshot lmodel.refine

# The peak and transform units are split into several files
LANE_RTL := rtl/mdt_pil_tab.v rtl/mdt_pil_bg.v rtl/mdt_pil.v rtl/mdt_fir.v \
            rtl/mdt_twiddle_rom.v $(sort $(wildcard rtl/mdt_sdf_*.v)) \
            rtl/mdt_ffw_ctl.v rtl/mdt_ffw.v rtl/mdt_xsp.v rtl/mdt_fiv_ctl.v rtl/mdt_fiv.v \
            rtl/mdt_sqrt.v $(sort $(wildcard rtl/mdt_pk*.v)) rtl/mdt_lane.v
LANE_CHK := dv/checkers/mdt_pil_chk.sv dv/checkers/mdt_fir_chk.sv \
            dv/checkers/mdt_sdf_chk.sv dv/checkers/mdt_pk_chk.sv

BENCHES    += lvm
lvm_TOP    := tb_lane_vs_model
lvm_SRCS   := $(COMMON_RTL) $(LANE_RTL) $(LANE_CHK) dv/model/mdt_lane_model_pkg.sv \
              dv/model/tb_lane_vs_model.sv
lvm_FLAGS  := -CFLAGS -O0
lvm_DEPS   := dv/model/mdt_lane_model_hist.svh

TESTS += lvm.pulse lvm.coded lvm.mixed lvm.auto lvm.random lvm.select

# Correlation error bound of the float model against the bit-exact chain
.PHONY: chain-bound
chain-bound:
	@cd dv/model && python3 chain_bound.py

# Study of the exact refinement of CODED channels, outside CI. The CODED
# top-level cases run first and leave their stimulus and frame files in
# $(BUILD)/top. Some of them fail their float check on the present RTL, so
# their verdicts are ignored and only the files are read.
CODED_STUDY_CASES := coded_2048 coded_512 coded_auto_2048_first coded_auto_1024_multi \
                     coded_auto_512_first coded_auto_256_multi coded_auto_1024_graded \
                     coded_zs_256_multi coded_zs_256_first coded_zs_512_multi coded_zs_512_first \
                     coded_zs_1024_multi coded_zs_1024_first coded_zs_2048_multi coded_zs_2048_first
STUDY_CASES ?= $(CODED_STUDY_CASES)

.PHONY: coded-study
coded-study: bench-lmodel
	-+@$(MAKE) --no-print-directory -k SEEDS=1 EXTRA_SEED_CASES= $(addprefix case-top.,$(STUDY_CASES))
	@cd dv/model && python3 coded_study.py --runs $(abspath $(BUILD))/top \
	  --bench $(abspath $(BUILD))/lmodel/Vtb_lane_model --work $(abspath $(BUILD))/coded_study \
	  --cases $(STUDY_CASES)

# Correlation SQNR per template class on the bit-exact transform model,
# outside CI. The class lines are counted, so a missing or unparsable
# figure fails as a crash does.
SQNR_TEMPLATE_CLASSES := 6
SQNR_TEMPLATE_LINE := ^SQNR TEMPLATES .+, N=[0-9]+: worst -?[0-9]+\.[0-9] dB, pooled -?[0-9]+\.[0-9] dB \([0-9]+ histograms, [0-9]+ templates,

.PHONY: sqnr-templates
sqnr-templates:
	@mkdir -p $(BUILD)
	@log=$(abspath $(BUILD))/sqnr_templates.log; \
	  (cd dv/model && python3 sqnr_templates.py) | tee $$log; rc=$${PIPESTATUS[0]}; \
	  lines=$$(grep -cE '$(SQNR_TEMPLATE_LINE)' $$log); \
	  if [ "$$lines" != "$(SQNR_TEMPLATE_CLASSES)" ]; then \
	    echo "sqnr-templates: $$lines of $(SQNR_TEMPLATE_CLASSES) class lines"; rc=1; fi; \
	  grep -qE '^SQNR TEMPLATES random binary at 2,048 points: worst [0-9.]+ dB, required 55 dB, met$$' $$log \
	    || { echo "sqnr-templates: random binary requirement not met or not reported"; rc=1; }; \
	  exit $$rc
