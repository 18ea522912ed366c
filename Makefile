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

# Compiler cache for the Verilator C++ builds, when ccache is installed.
# Paths under the repository are hashed relative to it, so the builds of the
# mutant copies hit the entries of the test run.
CCACHE := $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE         ?= $(CCACHE)
export CCACHE_DIR       ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR   ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

.PHONY: all lint lint-verilator lint-slang lint-header test elab clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-header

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

# Register header against the Interface Specification's tables
lint-header:
	@python3 dv/tests/check_header.py

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
# The two builds run side by side when JOBS allows, each in its own yosys
# process of about 4 GB. The log of a failing build is shown in full.
ELAB_PARALLEL := $(if $(filter 1,$(JOBS)),1,2)

.PHONY: $(addprefix elab-,$(BUILDS))

elab:
	@$(MAKE) --no-print-directory -k -j$(ELAB_PARALLEL) $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elaboration, $* build"
	@TMPDIR=/tmp SMALL=$(if $(filter small,$*),1,0) RTL_F=$(RTL_F) ELAB_DIR=$(BUILD)/elab \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl > $(BUILD)/elab/$*.out 2>&1 \
	  || { sed 's/^/$*: /' $(BUILD)/elab/$*.out; echo "elab: $* build FAIL"; exit 1; }
	@echo "elab: $* build PASS"

# ----------------------------------------------------------------------------
# Tests (unit fragments append to TEST_TARGETS)
# ----------------------------------------------------------------------------
TEST_TARGETS :=
-include dv/tests/unit/*/unit.mk
-include dv/model/model.mk
-include dv/harness/harness.mk
-include dv/streamgen/streamgen.mk

# Targets run side by side, each with part of the cores
TEST_PARALLEL ?= 3

# The itq test reads levels that the CAVLC testbench decodes, the two CABAC
# builds share their streams and model, the three ids_mbp targets share the
# small build, and the top-level sets read the streams that streams-check
# writes, so each group shares a build and runs in one make call, in order.
TEST_PAIRS  = test-cavlc test-itq test-cabac test-cabac-small test-mbp test-mbp-trace-small-wide \
              test-mbp-hold-spill streams-check test-top-cov test-top-rest
TEST_GROUPS = streams-check+test-top-cov+test-top-rest test-mbp+test-mbp-trace-small-wide+test-mbp-hold-spill \
              test-cavlc+test-itq test-cabac+test-cabac-small $(filter-out $(TEST_PAIRS),$(TEST_TARGETS))

# The stream generator and its model build come first, because several
# groups read them. Only the top-level group uses the harness builds, so it
# makes them itself while the unit groups run beside it. Every group leaves
# its coverage counts for make coverage.
test:
	@rm -rf $(COV_RUNS)
	@$(MAKE) --no-print-directory BUILD=$(BUILD) JOBS=$(JOBS) streamgen-tools
	@IDS_COV_DIR=$(abspath $(COV_RUNS)) \
	  bash dv/tests/run_targets.sh $(BUILD) $(TEST_PARALLEL) $(JOBS) $(TEST_GROUPS)

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Synthesis and layout of one block on ASAP7 (outside CI)
# ----------------------------------------------------------------------------
SYN_UNIT   ?= ids_cabac_engine
SYN_FILES  ?= $(abspath rtl/cabac/ids_cabac_tables_pkg.sv rtl/cabac/ids_cabac_engine.sv)
SYN_TARGET ?= finish

.PHONY: synth-unit
synth-unit:
	@mkdir -p $(BUILD)/synth/$(SYN_UNIT)
	cd $(BUILD)/synth/$(SYN_UNIT) && TMPDIR=/tmp \
	  IDS_SYN_DIR=$(abspath syn/orfs) DESIGN_NAME=$(SYN_UNIT) \
	  VERILOG_FILES="$(SYN_FILES)" NUM_CORES=$(JOBS) \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/orfs/config.mk) \
	    WORK_HOME=$(abspath $(BUILD)/synth/$(SYN_UNIT)) $(SYN_TARGET)

-include syn/syn.mk
-include syn/pnr.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/gls/gls.mk
