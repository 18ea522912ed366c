# ============================================================================
# coverage.mk : line, branch and cover point measurement
# ============================================================================

COV_DIR     := $(BUILD)/coverage
COV_RUNS    := $(COV_DIR)/runs
COV_TARGET  ?= 90
# The coverage counters add warnings of their own (UNOPTFLAT in ids_cavlc,
# SIDEEFFECT in the ids_itq checkers), which would stop the unit builds that
# run without -Wno-fatal. make lint checks the RTL without the counters.
COV_FLAGS   := --coverage-line --coverage-user -Wno-UNOPTFLAT -Wno-SIDEEFFECT
COV_SOURCES := $(abspath dv/coverage/ids_cov.vlt dv/coverage/ids_cov_dump.sv \
                 dv/coverage/ids_cov_bind.sv dv/coverage/ids_cov_dump.cpp)
COV_GROUPS  := $(filter-out model-check,$(TEST_GROUPS))

# Every unit test build counts coverage, so that make test leaves the counts
# of each group in COV_RUNS and make coverage only merges them. The generated
# C++ is compiled in a fixed number of groups, whatever JOBS is, so that the
# unmutated copies of make mutants take their objects from the compiler cache.
$(filter-out test-top-%,$(TEST_TARGETS)): VERILATOR += --output-groups 4 $(COV_FLAGS) $(COV_SOURCES)

# ----------------------------------------------------------------------------
# Top-level rows
# ----------------------------------------------------------------------------
# The counters cost a top-level run about a third more time, so make test
# runs the default set and the rows of top_runs.txt on harness builds with
# counters, and the other rows of the full and later sets on the plain builds.
HARNESS_COV_DIR := $(BUILD)/harness-cov
COV_TOP         := $(shell awk '$$2 == "default" { print $$1 }' dv/tests/top_tests.txt) \
                   $(shell grep -vE '^(\#|$$)' dv/coverage/top_runs.txt | cut -d' ' -f1)
COV_REST        := $(filter-out $(COV_TOP),$(shell awk '$$1 !~ /^\#/ && \
                     ($$2 == "full" || $$2 == "later") { print $$1 }' dv/tests/top_tests.txt))
COV_TOP_LOG     := $(HARNESS_COV_DIR)/summary.txt

$(eval $(call harness_build,large,0,$(HARNESS_COV_DIR)))
$(eval $(call harness_build,small,1,$(HARNESS_COV_DIR)))
$(HARNESS_COV_DIR)/%: VERILATOR += $(COV_FLAGS) $(COV_SOURCES)

.PHONY: harness-cov test-top-cov test-top-rest coverage

harness-cov: $(HARNESS_COV_DIR)/large/Vids_top $(HARNESS_COV_DIR)/small/Vids_top

test-top-cov: harness-cov
	@set -o pipefail; dv/tests/run_top.sh --set default,full,later \
	  --only $$(echo $(COV_TOP) | tr ' ' ',') --build $(HARNESS_COV_DIR) --jobs $(JOBS) \
	  | tee $(COV_TOP_LOG)

test-top-rest: harness
	dv/tests/run_top.sh --set default,full,later --only $$(echo $(COV_REST) | tr ' ' ',') \
	  --build $(HARNESS_DIR) --jobs $(JOBS)

TEST_TARGETS += test-top-cov test-top-rest

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# Groups of make test without counts in COV_RUNS run first, so the target
# also works alone. A failing test, a group without counts, a missing cover
# point or a unit below target that is not a known issue fails.
coverage:
	@$(MAKE) --no-print-directory BUILD=$(BUILD) JOBS=$(JOBS) harness harness-cov streamgen-tools
	@rc=0; \
	IDS_COV_DIR=$(abspath $(COV_RUNS)) bash dv/tests/run_targets.sh --missing $(BUILD) \
	  $(TEST_PARALLEL) $(JOBS) $(COV_GROUPS) || rc=1; \
	for group in $(COV_GROUPS); do \
	  ls $(COV_RUNS)/$$group/*.dat >/dev/null 2>&1 || { echo "coverage: no counts from $$group"; rc=1; }; \
	done; \
	files=$$(ls $(COV_RUNS)/*/*.dat 2>/dev/null | wc -l); \
	echo "coverage: merging $$files files"; \
	[ $$files -gt 0 ] || { echo "coverage: no coverage data written"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_RUNS)/*/*.dat || exit 1; \
	python3 dv/coverage/cov_report.py $(COV_DIR)/merged.dat dv/coverage/exclusions \
	  dv/tests/known_issues.txt $(COV_TARGET) | tee $(COV_DIR)/report.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	points=$$(grep -h '^cover points hit:' $(COV_TOP_LOG)); \
	echo "coverage: $${points:-cover point summary missing}"; \
	grep -q '^cover points not hit' $(COV_TOP_LOG) && rc=1; \
	[ -n "$$points" ] || rc=1; \
	[ $$rc = 0 ] && echo "coverage: PASS" || { echo "coverage: FAIL"; exit 1; }
