# ============================================================================
# cover.mk : instrumented runs, merged coverage and per-unit report
# ============================================================================

COV_BUILD   ?= $(BUILD)/cov
COVERAGE_DIR ?= $(abspath $(COV_BUILD))/dat
COV_RESULTS ?= $(COV_BUILD)/results
COV_SEEDS    = $(or $(SEEDS),$(SEED))
COV_FLAGS   := --coverage-line --coverage-user -DMDT_COVERAGE

# The coverage set-up function of the top bench (about 35,000 points in one
# function) is start-up code and is compiled at -O0 with the rest of it
# (VL_OPT in the Makefile). GCC needs over 40 minutes for it at -O1.

COV_REPORT = python3 scripts/coverage_report.py --dat-dir $(COVERAGE_DIR) \
             --tests "$(TEST_LIST)" --seeds "$(COV_SEEDS)" --results-dir $(COV_RESULTS) \
             --extra-seeds "$(EXTRA_SEEDS)" \
             --extra-seed-cases "$(filter $(TEST_LIST),$(EXTRA_SEED_CASES))" \
             --known "$(KNOWN_FAILURES)" --file-list $(TOP_F) \
             --points dv/cover/cover_points.txt --exclusions dv/cover/exclusions.txt \
             --known-misses dv/cover/known_misses.txt \
             --merged $(COVERAGE_DIR)/merged.dat --missed

.PHONY: coverage coverage-report

# Instrumented benches live in their own folder, because a bench binary
# does not depend on the build flags and would otherwise be reused
coverage:
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); \
	  COVERAGE_DIR=$(COVERAGE_DIR) $(MAKE) --no-print-directory BUILD=$(COV_BUILD) \
	    VL_EXTRA_FLAGS="$(COV_FLAGS)" test; \
	  rc=$$?; \
	  echo "instrumented build and run: $$(( $$(date +%s) - start )) s"; \
	  $(COV_REPORT); \
	  report=$$?; \
	  if [ $$rc -ne 0 ]; then echo "FAIL coverage: instrumented test run failed"; fi; \
	  [ $$rc -eq 0 ] && [ $$report -eq 0 ]

coverage-report:
	@test -d "$(COVERAGE_DIR)" || { echo "FAIL coverage: no folder $(COVERAGE_DIR)"; exit 1; }
	@$(COV_REPORT)
