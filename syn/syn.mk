# ============================================================================
# syn.mk : unit-by-unit ASAP7 synthesis and slow-corner timing
# ============================================================================

SYN_DIR       := $(BUILD)/syn
SYN_ALL_UNITS := cmd bsr cavlc cabac mbp itq ref mci ipr dbf axi ent_mux
SYN_UNITS     ?= $(SYN_ALL_UNITS)
SYN_COMMON    := $(abspath $(shell grep -v -e '^-f' -e '^rtl/top/' $(RTL_F)))
SYN_SDC       := $(abspath syn/orfs/constraints.sdc)
# The flow's yosys rule has two targets and no grouping, so a parallel make
# would run the same synthesis twice into one directory.
SYN_ORFS       = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
                   DESIGN_CONFIG=$(abspath syn/orfs/config.mk)

syn_files = $(SYN_COMMON) $(abspath $(if $(filter ent_mux,$(1)), \
              rtl/top/ids_ent_mux.sv,$(shell cat rtl/$(1)/$(1).f)))

.PHONY: synth syn-force
syn-force:

# ----------------------------------------------------------------------------
# One unit of one build
# ----------------------------------------------------------------------------
# A unit that fails to elaborate, synthesize or time leaves its status and log
# behind instead of stopping the other units, so the summary lists it. The
# flow's own outputs are removed first, because the flow keeps any netlist
# that is newer than the sources, such as one copied from another run.
define syn_unit
$(SYN_DIR)/$(1)/$(2)/status: syn-force
	@mkdir -p $$(@D)
	@rm -rf $$(@D)/status $$(@D)/figures.txt $$(@D)/macros.txt $$(@D)/paths*.txt \
	  $$(@D)/results $$(@D)/objects $$(@D)/logs $$(@D)/reports
	@git describe --always --dirty > $$(@D)/revision
	@echo "synth: $(1) build, ids_$(2)"
	@cd $$(@D) && TMPDIR=/tmp IDS_SYN_DIR=$(abspath syn/orfs) \
	  DESIGN_NAME=ids_$(2) VERILOG_FILES="$(call syn_files,$(2))" \
	  VERILOG_TOP_PARAMS="SMALL $(if $(filter small,$(1)),1,0)" NUM_CORES=1 \
	  $(SYN_ORFS) WORK_HOME=$(abspath $(SYN_DIR)/$(1)/$(2)) synth \
	  > synth.log 2>&1 || { echo synth-failed > status; exit 0; }; \
	libs=$$$$($(SYN_ORFS) IDS_SYN_DIR=$(abspath syn/orfs) DESIGN_NAME=ids_$(2) \
	  WORK_HOME=$(abspath $(SYN_DIR)/$(1)/$(2)) print-LIB_FILES 2>/dev/null \
	  | sed -n 's/^LIB_FILES: //p'); \
	LIB_FILES="$$$$libs" DESIGN_NAME=ids_$(2) REPORT_DIR=. SDC_FILE=$(SYN_SDC) \
	  NETLIST=results/asap7/ids_$(2)/base/1_2_yosys.v \
	  sta -no_splash -exit $(abspath syn/sta.tcl) > sta.log 2>&1 \
	  && grep -q '^violations' figures.txt \
	  || { echo sta-failed > status; exit 0; }; \
	echo ok > status
endef

$(foreach b,$(BUILDS),$(foreach u,$(SYN_ALL_UNITS),\
  $(eval $(call syn_unit,$(b),$(u)))))

# ----------------------------------------------------------------------------
# Whole design from the unit netlists
# ----------------------------------------------------------------------------
# Only the units of SYN_UNITS are synthesized again. The others keep the
# netlists of their last run, and a unit without a netlist stays a blackbox,
# which the summary reports.
define syn_top
$(SYN_DIR)/$(1)/top/status: syn-force $(foreach u,$(SYN_UNITS),$(SYN_DIR)/$(1)/$(u)/status)
	@mkdir -p $$(@D)
	@rm -f $$(@D)/status $$(@D)/figures.txt $$(@D)/macros.txt $$(@D)/paths*.txt
	@git describe --always --dirty > $$(@D)/revision
	@echo "synth: $(1) build, ids_top over the unit netlists"
	@libs=$$$$(cd $$(@D) && $(SYN_ORFS) IDS_SYN_DIR=$(abspath syn/orfs) \
	  DESIGN_NAME=ids_top VERILOG_FILES=$(abspath $(RTL_F)) \
	  WORK_HOME=$(abspath $(SYN_DIR)/$(1)/top) print-LIB_FILES 2>/dev/null \
	  | sed -n 's/^LIB_FILES: //p'); \
	TMPDIR=/tmp LIB_FILES="$$$$libs" SMALL=$(if $(filter small,$(1)),1,0) \
	  RTL_F=$(RTL_F) OUT=$$(@D)/ids_top.v \
	  $(YOSYS) -q -l $$(@D)/stitch.log -c syn/stitch.tcl > /dev/null 2>&1 \
	  || { echo stitch-failed > $$(@D)/status; exit 0; }; \
	netlists=$$(@D)/ids_top.v; \
	for unit in $$$$(cat $$(@D)/ids_top.v.units); do \
	  dir=$(SYN_DIR)/$(1)/$$$${unit#ids_}; \
	  [ "$$$$(cat $$$$dir/status 2>/dev/null)" = ok ] && netlists="$$$$netlists \
	    $$$$dir/results/asap7/$$$$unit/base/1_2_yosys.v"; \
	done; \
	LIB_FILES="$$$$libs" DESIGN_NAME=ids_top REPORT_DIR=$$(@D) SDC_FILE=$(SYN_SDC) \
	  NETLIST="$$$$netlists" sta -no_splash -exit syn/sta.tcl > $$(@D)/sta.log 2>&1 \
	  && grep -q '^violations' $$(@D)/figures.txt \
	  || { echo sta-failed > $$(@D)/status; exit 0; }; \
	echo ok > $$(@D)/status
endef

$(foreach b,$(BUILDS),$(eval $(call syn_top,$(b))))

SYN_STATUS := $(foreach b,$(BUILDS),$(SYN_DIR)/$(b)/top/status)

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# Exits nonzero when a unit failed or a setup path has negative slack.
.PHONY: syn-units
syn-units: $(SYN_STATUS)

synth:
	@$(MAKE) --no-print-directory -j$(JOBS) syn-units
	@SYN_DIR=$(SYN_DIR) BUILDS="$(BUILDS)" UNITS="$(SYN_ALL_UNITS)" \
	  bash syn/summary.sh | tee $(SYN_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}

# ----------------------------------------------------------------------------
# Macro path in lint and simulation
# ----------------------------------------------------------------------------
# The RAM wrappers select the macro composition when IDS_ASAP7_MACROS is
# defined. These runs use the project's own macro models (syn/ids_ram_macros.v).
SYN_MACRO_F := syn/macros.f

.PHONY: lint-macros test-top-macros
lint: lint-macros

lint-macros:
	@echo "macro path:"
	@$(MAKE) --no-print-directory lint-verilator lint-slang RTL_F=$(SYN_MACRO_F)

test-top-macros:
	@$(MAKE) --no-print-directory test-top RTL_F=$(SYN_MACRO_F) \
	  HARNESS_DIR=$(BUILD)/harness-macros
