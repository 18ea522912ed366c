# ============================================================================
# unit.mk : inter prediction test, large and small builds
# ============================================================================

MCI_TB_SRC := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_slice_if.sv \
              rtl/if/ids_mvpart_if.sv rtl/if/ids_refpix_if.sv rtl/if/ids_pred_if.sv \
              rtl/common/ids_fifo.sv rtl/common/ids_ram_1r1w.sv $(shell cat rtl/mci/mci.f) \
              dv/checkers/ids_mci_chk.sv dv/checkers/ids_mci_filt_chk.sv dv/checkers/ids_mci_bank_chk.sv \
              dv/checkers/ids_mci_wp_chk.sv dv/checkers/ids_mci_wp_lane_chk.sv dv/checkers/ids_mci_buf_chk.sv \
              dv/tests/unit/mci/ids_mci_tb.sv

MCI_MODEL_SRC := $(abspath $(filter-out %ids_model_main.cpp,$(wildcard dv/model/*.cpp)))

# Interpolation rate of each build, in samples a cycle
MCI_MIN_RATE_large := 16
MCI_MIN_RATE_small := 4

TEST_TARGETS += test-mci-large test-mci-small test-mci-rate-large test-mci-rate-small

# The function and rate targets share one build per variant and may run side
# by side, so the build is serialized.
MCI_BUILD = mkdir -p $(BUILD)/mci/$* && \
	  flock $(BUILD)/mci/$*.lock $(VERILATOR) --cc --exe --build --assert -O2 --build-jobs $(JOBS) \
	  --x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  -Mdir $(BUILD)/mci/$* --top-module ids_mci_tb -GSMALL=$(if $(filter small,$*),1,0) \
	  $(MCI_TB_SRC) dv/tests/unit/mci/tb_mci.cpp $(MCI_MODEL_SRC) \
	  -CFLAGS "-std=c++17 -I$(abspath dv/model)" >/dev/null

.PHONY: test-mci-large test-mci-small test-mci-rate-large test-mci-rate-small
test-mci-large test-mci-small: test-mci-%:
	$(MCI_BUILD)
	$(BUILD)/mci/$*/Vids_mci_tb +verilator+rand+reset+2 +verilator+seed+11

test-mci-rate-large test-mci-rate-small: test-mci-rate-%:
	$(MCI_BUILD)
	$(BUILD)/mci/$*/Vids_mci_tb +verilator+rand+reset+2 +verilator+seed+11 --rate-only \
	  --min-rate $(MCI_MIN_RATE_$*)
