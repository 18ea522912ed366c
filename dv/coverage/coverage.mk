# ============================================================================
# coverage.mk : line, branch and cover point measurement of make test
# ============================================================================

COV_DIR     := $(BUILD)/coverage
COV_RUNS    := $(COV_DIR)/runs
COV_TARGET  ?= 90
COV_FLAGS   := --coverage-line --coverage-user
COV_SOURCES := $(abspath dv/coverage/ids_cov_dump.sv dv/coverage/ids_cov_bind.sv \
                 dv/coverage/ids_cov_dump.cpp)
COV_TOP_LOG := $(COV_DIR)/build/test/streams-check+test-top-all.log

.PHONY: coverage

# The same tests as make test, built with coverage into their own folder.
# A failing test, a missing cover point or a figure below target fails.
coverage:
	@rm -rf $(COV_RUNS) && mkdir -p $(COV_RUNS)
	@start=$$(date +%s); rc=0; \
	IDS_COV_DIR=$(abspath $(COV_RUNS)) $(MAKE) --no-print-directory BUILD=$(COV_DIR)/build \
	  JOBS=$(JOBS) VERILATOR="$(VERILATOR) $(COV_FLAGS) $(COV_SOURCES)" test || rc=1; \
	echo "coverage: tests ran for $$(( $$(date +%s) - start )) s"; \
	ls $(COV_RUNS)/*.dat >/dev/null 2>&1 || { echo "coverage: no coverage data written"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_RUNS)/*.dat || exit 1; \
	python3 dv/coverage/cov_report.py $(COV_DIR)/merged.dat dv/coverage/exclusions \
	  $(COV_TARGET) | tee $(COV_DIR)/report.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	points=$$(grep -h '^cover points hit:' $(COV_TOP_LOG)); \
	echo "coverage: $${points:-cover point summary missing}"; \
	grep -q '^cover points not hit' $(COV_TOP_LOG) && rc=1; \
	[ -n "$$points" ] || rc=1; \
	[ $$rc = 0 ] && echo "coverage: PASS" || { echo "coverage: FAIL"; exit 1; }
