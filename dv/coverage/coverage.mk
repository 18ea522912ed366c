# ============================================================================
# coverage.mk : line, branch and cover point measurement
# ============================================================================

COV_DIR     := $(BUILD)/coverage
COV_RUNS    := $(COV_DIR)/runs
COV_TARGET  ?= 90
# The coverage counters add warnings of their own (UNOPTFLAT in ids_cavlc,
# SIDEEFFECT in the ids_itq checkers), which stop the unit builds that run
# without -Wno-fatal. make lint checks the RTL without them.
COV_FLAGS   := --coverage-line --coverage-user -Wno-fatal
COV_SOURCES := $(abspath dv/coverage/ids_cov_dump.sv dv/coverage/ids_cov_bind.sv \
                 dv/coverage/ids_cov_dump.cpp)
COV_TOP     := $(shell awk '$$2 == "default" { print $$1 }' dv/tests/top_tests.txt) \
               $(shell grep -vE '^(\#|$$)' dv/coverage/top_runs.txt | cut -d' ' -f1)
COV_GROUPS  := streams-check+coverage-top \
               $(filter-out streams-check+test-top-all model-check,$(TEST_GROUPS))
COV_TOP_LOG := $(COV_DIR)/build/test/streams-check+coverage-top.log

.PHONY: coverage coverage-runs coverage-top

# Every unit test and the top-level default set with the rows of
# top_runs.txt, built with coverage into their own folder. A failing test,
# a missing cover point or a unit below target that is not a known issue
# fails.
coverage:
	@rm -rf $(COV_RUNS) && mkdir -p $(COV_RUNS)
	@start=$$(date +%s); rc=0; \
	IDS_COV_DIR=$(abspath $(COV_RUNS)) $(MAKE) --no-print-directory BUILD=$(COV_DIR)/build \
	  JOBS=$(JOBS) VERILATOR="$(VERILATOR) $(COV_FLAGS) $(COV_SOURCES)" coverage-runs || rc=1; \
	echo "coverage: tests ran for $$(( $$(date +%s) - start )) s"; \
	ls $(COV_RUNS)/*.dat >/dev/null 2>&1 || { echo "coverage: no coverage data written"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_RUNS)/*.dat || exit 1; \
	python3 dv/coverage/cov_report.py $(COV_DIR)/merged.dat dv/coverage/exclusions \
	  dv/tests/known_issues.txt $(COV_TARGET) | tee $(COV_DIR)/report.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	points=$$(grep -h '^cover points hit:' $(COV_TOP_LOG)); \
	echo "coverage: $${points:-cover point summary missing}"; \
	grep -q '^cover points not hit' $(COV_TOP_LOG) && rc=1; \
	[ -n "$$points" ] || rc=1; \
	[ $$rc = 0 ] && echo "coverage: PASS" || { echo "coverage: FAIL"; exit 1; }

# The stream generator's tools come first, because several groups use them
coverage-runs:
	@$(MAKE) --no-print-directory -j$(JOBS) BUILD=$(BUILD) JOBS=$(JOBS) streamgen-tools
	@bash dv/tests/run_targets.sh $(BUILD) $(TEST_PARALLEL) $(JOBS) $(COV_GROUPS)

# Both harness builds at once, while the other groups run
coverage-top:
	@$(MAKE) --no-print-directory -j2 BUILD=$(BUILD) JOBS=$(JOBS) harness
	dv/tests/run_top.sh --set default,full,later --only $$(echo $(COV_TOP) | tr ' ' ',') \
	  --build $(HARNESS_DIR) --jobs $(JOBS)
