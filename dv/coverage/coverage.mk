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
COV_SOURCES := $(abspath dv/coverage/ids_cov_dump.sv dv/coverage/ids_cov_bind.sv \
                 dv/coverage/ids_cov_dump.cpp)
COV_GROUPS  := $(filter-out model-check,$(TEST_GROUPS))
COV_TOP_LOG := $(BUILD)/test/$(filter %test-top-all,$(TEST_GROUPS)).log

# Every test build counts coverage, so that make test leaves the counts of
# each group in COV_RUNS and make coverage only merges them.
$(TEST_TARGETS) harness: VERILATOR += $(COV_FLAGS) $(COV_SOURCES)

.PHONY: coverage

# Groups of make test without counts in COV_RUNS run first, so the target
# also works alone. A failing test, a group without counts, a missing cover
# point or a unit below target that is not a known issue fails.
coverage:
	@$(MAKE) --no-print-directory BUILD=$(BUILD) JOBS=$(JOBS) harness streamgen-tools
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
