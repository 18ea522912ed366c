# ============================================================================
# harness.mk : top-level harness build and test targets
# ============================================================================

HARNESS_DIR     := $(BUILD)/harness
HARNESS_SOURCES := $(wildcard dv/harness/*.cpp)
HARNESS_HEADERS := $(wildcard dv/harness/*.h) include/ids_regs.h
HARNESS_RTL     := $(shell find rtl -name '*.sv' -o -name '*.f') $(wildcard dv/checkers/*)
HARNESS_CHECKS  := $(wildcard dv/checkers/checkers.f)
HARNESS_OPT     ?= -O1

# Verilator build per build variant, large (SMALL=0) and small (SMALL=1),
# in the folder given
define harness_build
$(3)/$(1)/Vids_top: $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(HARNESS_RTL)
	@mkdir -p $(3)/$(1)
	$$(VERILATOR) --cc --exe --build --assert -O2 --build-jobs $(JOBS) \
	  -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module ids_top -GSMALL=$(2) -f $(RTL_F) $(if $(HARNESS_CHECKS),-f $(HARNESS_CHECKS)) \
	  --Mdir $(3)/$(1) \
	  -CFLAGS "-std=c++17 -DIDS_SMALL=$(2) -I$(CURDIR)/include -I$(CURDIR)/dv/harness" \
	  -MAKEFLAGS "OPT_FAST=$(HARNESS_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(HARNESS_OPT)" \
	  $(addprefix $(CURDIR)/,$(HARNESS_SOURCES)) > $(3)/$(1)/build.log 2>&1 \
	  || { tail -40 $(3)/$(1)/build.log; exit 1; }
endef

$(eval $(call harness_build,large,0,$(HARNESS_DIR)))
$(eval $(call harness_build,small,1,$(HARNESS_DIR)))

.PHONY: harness test-top test-top-full test-top-later test-top-all

harness: $(HARNESS_DIR)/large/Vids_top $(HARNESS_DIR)/small/Vids_top

# The project-made streams of the full set come from the stream generator's
# run (make streams-check), which must have finished before these start.
test-top: harness
	dv/tests/run_top.sh --set default --build $(HARNESS_DIR) --jobs $(JOBS)

test-top-full: harness
	dv/tests/run_top.sh --set full --build $(HARNESS_DIR) --jobs $(JOBS)

test-top-later: harness
	dv/tests/run_top.sh --set later --build $(HARNESS_DIR) --jobs $(JOBS)

test-top-all: harness
	dv/tests/run_top.sh --set default,full,later --build $(HARNESS_DIR) --jobs $(JOBS)

# make test runs the rows of all three sets in two parts, test-top-cov and
# test-top-rest (coverage.mk)
