# ============================================================================
# Makefile : lint, test and elaboration entry points
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= 3
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
RTL_F      := rtl/ids.f
BUILDS     := large small

.PHONY: all lint lint-verilator lint-slang test elab clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  small=$$([ $$b = small ] && echo 1 || echo 0); \
	  echo "verilator lint, $$b build"; \
	  $(VERILATOR) --lint-only -Wall --top-module ids_top -GSMALL=$$small \
	    -f $(RTL_F) || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  small=$$([ $$b = small ] && echo 1 || echo 0); \
	  echo "slang, $$b build"; \
	  $(SLANG) --top ids_top -G SMALL=$$small -f $(RTL_F) || exit 1; \
	done

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  small=$$([ $$b = small ] && echo 1 || echo 0); \
	  echo "yosys elaboration, $$b build"; \
	  TMPDIR=/tmp SMALL=$$small RTL_F=$(RTL_F) ELAB_DIR=$(BUILD)/elab \
	    $(YOSYS) -q -l $(BUILD)/elab/$$b.log -c syn/elab.tcl || exit 1; \
	done

# ----------------------------------------------------------------------------
# Tests (unit fragments append to TEST_TARGETS)
# ----------------------------------------------------------------------------
TEST_TARGETS :=
-include dv/tests/unit/*/unit.mk
-include dv/model/model.mk
-include dv/harness/harness.mk

test: $(TEST_TARGETS)
	@echo "test: all targets passed ($(TEST_TARGETS))"

clean:
	rm -rf $(BUILD)
