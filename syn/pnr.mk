# ============================================================================
# pnr.mk : block-by-block ASAP7 layout and post-route timing
# ============================================================================

PNR_DIR    := $(BUILD)/pnr
PNR_LIST   := syn/blocks.txt
PNR_ALL    := $(shell awk '$$1 !~ /^\#/ && NF { print $$1 }' $(PNR_LIST))
PNR_BLOCKS ?= $(PNR_ALL)
PNR_CORES  ?= $(JOBS)
PNR_TARGET ?= finish
comma      := ,
# Flow files whose change makes a block's result stale, with its own line of
# the block list
PNR_FLOW   := syn/orfs/config.mk syn/orfs/constraints.sdc syn/pnr_elab.tcl

# Fields of a block line: name, build, top, parameters, sources, the children
# removed and nets cut, and optionally the core utilization of a block whose
# pins or macros need a larger die than its cells
pnr_field  = $(shell awk -v block=$(1) '$$1 == block { print $$$(2) }' $(PNR_LIST))
pnr_list   = $(filter-out -,$(subst $(comma), ,$(call pnr_field,$(1),$(2))))
pnr_files  = $(SYN_COMMON) $(abspath $(foreach s,$(call pnr_list,$(1),5), \
               $(if $(filter %.f,$(s)),$(shell cat $(s)),$(s))))
pnr_params = $(subst =, ,$(call pnr_list,$(1),4))
# Removed children are module names, cuts are net paths or port patterns
pnr_cuts   = $(foreach n,$(call pnr_list,$(1),6),$(if $(findstring .,$(n))$(findstring *,$(n)),$(n)))
pnr_boxes  = $(filter-out $(call pnr_cuts,$(1)),$(call pnr_list,$(1),6))
# A top given as unit.instance is laid out under the block's own name
pnr_top    = $(call pnr_field,$(1),3)
pnr_unit   = $(firstword $(subst ., ,$(call pnr_top,$(1))))
pnr_inst   = $(patsubst $(call pnr_unit,$(1)).%,%,$(filter $(call pnr_unit,$(1)).%,$(call pnr_top,$(1))))
pnr_design = $(if $(call pnr_inst,$(1)),$(1),$(call pnr_top,$(1)))
pnr_elab   = $(strip $(call pnr_inst,$(1)) $(call pnr_list,$(1),6))
pnr_result = results/asap7/$(call pnr_design,$(1))/base
pnr_util   = $(addprefix CORE_UTILIZATION=,$(call pnr_list,$(1),7))

.PHONY: pnr pnr-sta pnr-summary pnr-force
pnr-force:

# ----------------------------------------------------------------------------
# One block
# ----------------------------------------------------------------------------
# The flow runs from the RTL to the routed and filled layout in the block's own
# folder. Its revision and hashes of its source files and of the flow files
# are recorded first, the files named from the repository root, so the summary
# can tell a result of older RTL or an older flow in whichever clone it runs.
# A block below its unit, or with removed children or cuts, is first
# elaborated by pnr_elab.tcl, which turns their nets into block ports, and the
# flow reads that source. The post-route timing runs once per corner with that
# corner's libraries and the extracted parasitics.
pnr_env = TMPDIR=/tmp IDS_SYN_DIR=$(abspath syn/orfs) \
  DESIGN_NAME=$(call pnr_design,$(1)) WORK_HOME=$(abspath $(PNR_DIR)/$(1))

define pnr_block
$(PNR_DIR)/$(1)/status: pnr-force
	@mkdir -p $$(@D)
	@rm -rf $$(@D)/status $$(@D)/sta_* $$(@D)/results $$(@D)/objects $$(@D)/logs \
	  $$(@D)/reports $$(@D)/block.v
	@git describe --always --dirty > $$(@D)/revision
	@printf "%s\n" $(patsubst $(CURDIR)/%,%,$(call pnr_files,$(1))) > $$(@D)/sources
	@cat $(call pnr_files,$(1)) | sha256sum | cut -c1-16 > $$(@D)/rtl_hash
	@{ cat $(PNR_FLOW); awk '$$$$1 == "$(1)"' $(PNR_LIST); } | sha256sum | cut -c1-16 \
	  > $$(@D)/flow_hash
	@echo "pnr: $(1), $(call pnr_top,$(1)) $(call pnr_field,$(1),4)"
ifeq ($(call pnr_elab,$(1)),)
	@cd $$(@D) && $(pnr_env) VERILOG_FILES="$(call pnr_files,$(1))" \
	  VERILOG_TOP_PARAMS="$(call pnr_params,$(1))" NUM_CORES=$(PNR_CORES) \
	  $(SYN_ORFS) $(call pnr_util,$(1)) $(PNR_TARGET) > flow.log 2>&1 \
	  || { echo flow-failed > status; exit 0; }
else
	@libs=$$$$(cd $$(@D) && $(pnr_env) $(SYN_ORFS) print-ADDITIONAL_LIBS 2>/dev/null \
	  | sed -n 's/^ADDITIONAL_LIBS: //p'); \
	TMPDIR=/tmp TOP=$(call pnr_unit,$(1)) INST="$(call pnr_inst,$(1))" \
	  DESIGN=$(call pnr_design,$(1)) PARAMS="$(call pnr_params,$(1))" \
	  BLACKBOXES="$(call pnr_boxes,$(1))" CUTS="$(call pnr_cuts,$(1))" \
	  LIB_FILES="$$$$libs" \
	  FILES="$(call pnr_files,$(1))" OUT=$$(@D)/block.v \
	  $(YOSYS) -q -l $$(@D)/elab.log -c syn/pnr_elab.tcl > /dev/null 2>&1 \
	  || { echo elab-failed > $$(@D)/status; exit 0; }; \
	cd $$(@D) && $(pnr_env) VERILOG_FILES=$(abspath $(PNR_DIR)/$(1))/block.v \
	  NUM_CORES=$(PNR_CORES) $(SYN_ORFS) $(call pnr_util,$(1)) $(PNR_TARGET) \
	  > flow.log 2>&1 || { echo flow-failed > status; exit 0; }
endif
	@[ -f $$(@D)/status ] || $(MAKE) --no-print-directory pnr-sta-$(1)

.PHONY: pnr-sta-$(1)
pnr-sta-$(1):
	@rm -rf $(PNR_DIR)/$(1)/status $(PNR_DIR)/$(1)/sta_*
	@cd $(PNR_DIR)/$(1) && for corner in WC BC; do \
	  libs=$$$$($(pnr_env) $(SYN_ORFS) print-$$$${corner}_LIB_FILES 2>/dev/null \
	    | sed -n "s/^$$$${corner}_LIB_FILES: //p"); \
	  mkdir -p sta_$$$$corner; \
	  LIB_FILES="$$$$libs" DESIGN_NAME=$(call pnr_design,$(1)) \
	    REPORT_DIR=sta_$$$$corner SDC_FILE=$(SYN_SDC) \
	    NETLIST=$(call pnr_result,$(1))/6_final.v \
	    SPEF=$(call pnr_result,$(1))/6_final.spef \
	    sta -no_splash -exit $(abspath syn/sta.tcl) > sta_$$$$corner.log 2>&1 \
	    && grep -q '^reset_wns' sta_$$$$corner/figures.txt \
	    || { echo sta-failed > status; exit 0; }; \
	done; \
	echo done > status
endef

$(foreach b,$(PNR_ALL),$(eval $(call pnr_block,$(b))))

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------
# Exits nonzero when a block failed, was not run, has a violation or was run
# on RTL that has changed since.
pnr: $(foreach b,$(PNR_BLOCKS),$(PNR_DIR)/$(b)/status)
	@$(MAKE) --no-print-directory pnr-summary

pnr-sta: $(foreach b,$(PNR_BLOCKS),pnr-sta-$(b))
	@$(MAKE) --no-print-directory pnr-summary

pnr-summary:
	@python3 syn/pnr_summary.py $(PNR_LIST) $(PNR_DIR) "$(PNR_FLOW)" $(PNR_BLOCKS) \
	  | tee $(PNR_DIR)/summary.txt; exit $${PIPESTATUS[0]}
