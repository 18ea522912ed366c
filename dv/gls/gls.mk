# ============================================================================
# gls.mk : gate-level runs of the large build's netlist
# ============================================================================

GLS_DIR      := $(BUILD)/gls
GLS_SYN_DIR  ?= $(BUILD)/syn/large
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_MACROS   := syn/ids_ram_macros.v
GLS_TEST     ?= ippp-ref1
GLS_LIMIT    ?= 36000
GLS_OPT      ?= -O1
GLS_VFLAGS   ?=
GLS_MEMORY   ?=
GLS_ULIMIT    = $(if $(GLS_MEMORY),ulimit -v $(GLS_MEMORY) &&)
GLS_NETLISTS  = $(wildcard $(GLS_SYN_DIR)/top/ids_top.v \
                  $(GLS_SYN_DIR)/*/results/asap7/ids_*/base/1_2_yosys.v)

# Warnings of the cell models and the netlists, not of the design
GLS_WAIVERS  := -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD

.PHONY: gls gls-netlists gls-top gls-reset gls-cost gls-unit

# ----------------------------------------------------------------------------
# Netlists and their revisions
# ----------------------------------------------------------------------------
# Every run checks the netlists first, and make gls once for both runs
gls-netlists:
	@[ -n "$(GLS_CHECKED)" ] || bash dv/gls/netlists.sh $(GLS_SYN_DIR) $(GLS_DIR)

# ----------------------------------------------------------------------------
# Verilator, harness of the top-level tests
# ----------------------------------------------------------------------------
# The bound checkers name internal signals of the RTL, which a netlist does not
# have, so this build leaves them out. GLS_VFLAGS adds Verilator options, and
# GLS_MEMORY caps the virtual memory of each compile in KiB.
$(GLS_DIR)/large/Vids_top: $(GLS_NETLISTS) $(GLS_MACROS) $(HARNESS_SOURCES) $(HARNESS_HEADERS) \
                           | gls-netlists
	@mkdir -p $(@D)
	@echo "gls: verilating the netlist, log in $(@D)/build.log"
	@$(GLS_ULIMIT) /usr/bin/time -v -o $(@D)/build.time \
	  $(VERILATOR) --cc --exe --build --build-jobs $(JOBS) $(GLS_VFLAGS) \
	  $(GLS_WAIVERS) --x-assign unique --x-initial unique \
	  --top-module ids_top $(GLS_CELLS) $(GLS_MACROS) -f $(GLS_DIR)/netlists.f \
	  --Mdir $(@D) \
	  -CFLAGS "-std=c++17 -DIDS_SMALL=0 -I$(CURDIR)/include -I$(CURDIR)/dv/harness" \
	  -MAKEFLAGS "OPT_FAST=$(GLS_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GLS_OPT)" \
	  $(addprefix $(CURDIR)/,$(HARNESS_SOURCES)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; grep -E 'Elapsed|Maximum resident' $(@D)/build.time; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(@D)/build.time

gls-top: gls-netlists $(GLS_DIR)/large/Vids_top
	IDS_TEST_LIMIT=$(GLS_LIMIT) dv/tests/run_top.sh --set default --only $(GLS_TEST) \
	  --build $(GLS_DIR) --jobs 1

# ----------------------------------------------------------------------------
# Icarus, reset from unknown state
# ----------------------------------------------------------------------------
$(GLS_DIR)/icarus/reset.vvp: $(GLS_NETLISTS) $(GLS_MACROS) dv/gls/ids_gls_reset_tb.sv \
                             | gls-netlists
	@mkdir -p $(@D)
	@echo "gls: compiling the netlist in Icarus, log in $(@D)/build.log"
	@$(GLS_ULIMIT) /usr/bin/time -v -o $(@D)/build.time \
	  iverilog -g2012 -s ids_gls_reset_tb -o $@.tmp dv/gls/ids_gls_reset_tb.sv \
	  $(GLS_CELLS) $(GLS_MACROS) -c $(GLS_DIR)/netlists.f > $(@D)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(@D)/build.log | tail -40; \
	       grep -E 'Elapsed|Maximum resident' $(@D)/build.time; exit 1; }
	@mv $@.tmp $@
	@grep -E 'Elapsed|Maximum resident' $(@D)/build.time

# The testbench ends with $$fatal and a FAIL line when a check fails, so both
# the exit code and the PASS line are required.
gls-reset: gls-netlists $(GLS_DIR)/icarus/reset.vvp
	@cd $(GLS_DIR)/icarus && $(GLS_ULIMIT) /usr/bin/time -v -o run.time vvp -n reset.vvp > run.log 2>&1; \
	  rc=$$?; \
	  grep -E '^(ERROR|PASS|FAIL)' run.log | head -40; \
	  grep -E 'Elapsed|Maximum resident' run.time; \
	  [ $$rc = 0 ] && grep -q '^PASS gls-reset' run.log \
	  || { echo "FAIL gls-reset: vvp exit $$rc, see $(GLS_DIR)/icarus/run.log"; exit 1; }

# ----------------------------------------------------------------------------
# Both runs
# ----------------------------------------------------------------------------
gls: gls-netlists
	@rc=0; \
	$(MAKE) --no-print-directory GLS_CHECKED=1 gls-top || rc=1; \
	$(MAKE) --no-print-directory GLS_CHECKED=1 gls-reset || rc=1; \
	echo; cat $(GLS_DIR)/revisions.txt; \
	[ $$rc = 0 ] && echo "gls: PASS" || { echo "gls: FAIL"; exit 1; }

# ----------------------------------------------------------------------------
# Unit netlists inside the RTL design
# ----------------------------------------------------------------------------
# Each unit of GLS_UNITS is replaced by its netlist, wrapped in the RTL unit's
# ports, and the rest of the design stays RTL. The bound checkers are left out
# as in the whole-netlist build. This fits where the whole netlist does not.
GLS_UNITS    ?= cavlc
GLS_MIX_DIR   = $(GLS_DIR)/unit-$(subst $(eval) ,-,$(strip $(GLS_UNITS)))
GLS_MIX_NETS  = $(foreach u,$(GLS_UNITS),$(GLS_SYN_DIR)/$(u)/results/asap7/ids_$(u)/base/1_2_yosys.v)

gls-unit:
	@for u in $(GLS_UNITS); do \
	  net=$(GLS_SYN_DIR)/$$u/results/asap7/ids_$$u/base/1_2_yosys.v; \
	  [ "$$(cat $(GLS_SYN_DIR)/$$u/status 2>/dev/null)" = ok ] && [ -s $$net ] \
	    || { echo "gls-unit: ids_$$u has no usable netlist ($$net)"; exit 1; }; \
	  echo "ids_$$u netlist, revision $$(cat $(GLS_SYN_DIR)/$$u/revision)"; \
	done
	@$(MAKE) --no-print-directory $(GLS_MIX_DIR)/large/Vids_top
	IDS_TEST_LIMIT=$(GLS_LIMIT) dv/tests/run_top.sh --set default --only $(GLS_TEST) \
	  --build $(GLS_MIX_DIR) --jobs 1

$(GLS_MIX_DIR)/large/Vids_top: $(GLS_MIX_NETS) $(GLS_MACROS) $(HARNESS_SOURCES) $(HARNESS_HEADERS) \
                               $(HARNESS_RTL) dv/gls/unit_wrapper.py
	@mkdir -p $(GLS_MIX_DIR)/src $(@D)
	@python3 dv/gls/unit_wrapper.py $(GLS_MIX_DIR)/src $(GLS_SYN_DIR) $(GLS_UNITS)
	@echo "gls-unit: verilating, log in $(@D)/build.log"
	@$(GLS_ULIMIT) /usr/bin/time -v -o $(@D)/build.time \
	  $(VERILATOR) --cc --exe --build --build-jobs $(JOBS) $(GLS_VFLAGS) \
	  $(GLS_WAIVERS) --x-assign unique --x-initial unique \
	  --top-module ids_top -GSMALL=0 -f $(GLS_MIX_DIR)/src/files.f $(GLS_CELLS) \
	  --Mdir $(@D) \
	  -CFLAGS "-std=c++17 -DIDS_SMALL=0 -I$(CURDIR)/include -I$(CURDIR)/dv/harness" \
	  -MAKEFLAGS "OPT_FAST=$(GLS_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GLS_OPT)" \
	  $(addprefix $(CURDIR)/,$(HARNESS_SOURCES)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; grep -E 'Elapsed|Maximum resident' $(@D)/build.time; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(@D)/build.time

# ----------------------------------------------------------------------------
# Compile cost of one unit netlist
# ----------------------------------------------------------------------------
# Verilates and elaborates the netlist of GLS_UNIT alone, so that the memory
# of the whole-design compiles can be judged before they are started.
GLS_UNIT       ?= cmd
GLS_COST_TOOLS ?= verilator icarus
GLS_COST_DIR    = $(GLS_DIR)/cost/$(GLS_UNIT)
GLS_UNIT_NET    = $(GLS_SYN_DIR)/$(GLS_UNIT)/results/asap7/ids_$(GLS_UNIT)/base/1_2_yosys.v

gls-cost:
	@[ -s $(GLS_UNIT_NET) ] || { echo "gls-cost: $(GLS_UNIT_NET) missing"; exit 1; }
	@rm -rf $(GLS_COST_DIR); mkdir -p $(GLS_COST_DIR)
	@echo "ids_$(GLS_UNIT): $$(grep -c '_ASAP7_75t_R ' $(GLS_UNIT_NET)) cells," \
	  "$$(grep -c 'DFF[A-Za-z0-9]*_ASAP7_75t_R ' $(GLS_UNIT_NET)) flip-flops," \
	  "revision $$(cat $(GLS_SYN_DIR)/$(GLS_UNIT)/revision)"
	@if [[ " $(GLS_COST_TOOLS) " == *" verilator "* ]]; then \
	  $(GLS_ULIMIT) /usr/bin/time -v -o $(GLS_COST_DIR)/verilator.time \
	    $(VERILATOR) --cc $(GLS_VFLAGS) $(GLS_WAIVERS) --x-assign unique --x-initial unique \
	    --top-module ids_$(GLS_UNIT) $(GLS_CELLS) $(GLS_MACROS) $(GLS_UNIT_NET) \
	    --Mdir $(GLS_COST_DIR)/verilator > $(GLS_COST_DIR)/verilator.log 2>&1 \
	    || { tail -5 $(GLS_COST_DIR)/verilator.log; exit 1; }; \
	  echo "verilator: $$(grep -E 'Elapsed|Maximum resident' $(GLS_COST_DIR)/verilator.time \
	    | sed 's/.*: //' | paste -sd' ') (wall time, KiB), C++ $$(du -sm $(GLS_COST_DIR)/verilator \
	    | cut -f1) MiB"; \
	fi
	@if [[ " $(GLS_COST_TOOLS) " == *" icarus "* ]]; then \
	  $(GLS_ULIMIT) /usr/bin/time -v -o $(GLS_COST_DIR)/icarus.time \
	    iverilog -tnull -g2012 -s ids_$(GLS_UNIT) $(GLS_CELLS) $(GLS_MACROS) $(GLS_UNIT_NET) \
	    > $(GLS_COST_DIR)/icarus.log 2>&1 \
	    || { grep -v 'sorry: ifnone' $(GLS_COST_DIR)/icarus.log | tail -5; exit 1; }; \
	  echo "icarus: $$(grep -E 'Elapsed|Maximum resident' $(GLS_COST_DIR)/icarus.time \
	    | sed 's/.*: //' | paste -sd' ') (wall time, KiB)"; \
	fi
