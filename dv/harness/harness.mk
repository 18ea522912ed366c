# ============================================================================
# harness.mk : top-level harness build and test targets
# ============================================================================

HARNESS_DIR     := $(BUILD)/harness
HARNESS_SOURCES := $(wildcard dv/harness/*.cpp)
HARNESS_HEADERS := $(wildcard dv/harness/*.h) include/ids_regs.h
HARNESS_RTL     := $(shell find rtl -name '*.sv' -o -name '*.f') $(wildcard dv/checkers/*)
HARNESS_CHECKS  := $(wildcard dv/checkers/checkers.f)
# The model's clocked code takes nearly all of a row's time. At -O2 a row ran
# in about a fifth less processor time than at -O1, for about 160 more
# seconds per build (Top-Level Verification, section 11).
HARNESS_OPT     ?= -O2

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

.PHONY: harness test-top test-top-full test-top-later test-top-all test-top-sweep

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

# ----------------------------------------------------------------------------
# Harness seed sweep of the B, direct, weighting and MBAFF rows (outside CI)
# ----------------------------------------------------------------------------
# MBAFF rows that exist for the large build only also run on the small build
# where their width allows. Needs the stream generator's run, as above.
SWEEP_SEEDS       ?= 2,3,4,5,6
SWEEP_BOTH_BUILDS := dmg-mbaff-62 mbaff-cabac-spatial mbaff-cabac-temporal \
                     mbaff-cavlc-spatial mbaff-cip mbaff-64 mbaff-colocated-rows \
                     mbaff-colocated-spatial sg-mbaff-deblock2 mbaff-dbf-parity mbaff \
                     dmg-mbaff-temporal-4 dmg-mbaff-outside mbaff-3840
SWEEP_OWN_BUILD   := dmg-mbaff-64 mbaff-cavlc-temporal mbaff-slices-idc mbaff-256-small \
                     mbaff-spill-small mbaff-spill-b-small sg-mbaff-weighted \
                     sg-mbaff-mixed-small mbaff-small dmg-retry-mbaff dmg-mbaff-cabac-3 \
                     dmg-mbaff-cavlc-7 dmg-mbaff-gap dmg-mbaff-cabac-split \
                     sg-listmod-temporal-mbaff-small mbaff-spill-17-cols \
                     mbaff-spill-reset-soft sg-mbaff-deblock2-wide sg-mbaff-mixed \
                     sg-listmod-temporal-mbaff dmg-mbaff-cabac-3-large \
                     sg-mmco3-temporal sg-listmod-temporal sg-listmod-spatial \
                     sg-direct-poc0 sg-direct-poc0-small sg-direct-poc1 bframes-spatial \
                     bframes-temporal spill-17-cols sg-bipred-explicit-cabac \
                     sg-bipred-explicit-cavlc weightp weightb-implicit bframes-cavlc \
                     spill-queue4 sg-deblock2-cabac-b perf-large-qp22 perf-large-qp26 \
                     perf-large-qp30 perf-small-qp22 perf-small-qp26 perf-small-qp30 \
                     perf-cavlc-qp22 perf-large-3840-qp22 perf-large-3840-qp26 \
                     perf-large-3840-qp30 perf-small-1920-qp22 perf-small-1920-qp26 \
                     perf-small-1920-qp30
sweep_comma       := ,
sweep_space       := $(sweep_comma:,=) $(sweep_comma:,=)
sweep_list         = $(subst $(sweep_space),$(sweep_comma),$(strip $(1)))
SWEEP_RUN          = dv/tests/run_top.sh --set full,later --build $(HARNESS_DIR) --jobs $(JOBS) \
                     --seeds $(SWEEP_SEEDS)

test-top-sweep: harness
	@status=0; \
	$(SWEEP_RUN) --both-builds --only $(call sweep_list,$(SWEEP_BOTH_BUILDS)) || status=1; \
	$(SWEEP_RUN) --only $(call sweep_list,$(SWEEP_OWN_BUILD)) || status=1; \
	exit $$status
