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

TEST_TARGETS += test-mci-large test-mci-small

.PHONY: test-mci-large test-mci-small
test-mci-large test-mci-small: test-mci-%:
	@mkdir -p $(BUILD)/mci/$*
	$(VERILATOR) --cc --exe --build --assert -O2 --build-jobs $(JOBS) --x-assign unique --x-initial unique \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  -Mdir $(BUILD)/mci/$* --top-module ids_mci_tb -GSMALL=$(if $(filter small,$*),1,0) \
	  $(MCI_TB_SRC) dv/tests/unit/mci/tb_mci.cpp $(MCI_MODEL_SRC) \
	  -CFLAGS "-std=c++17 -I$(abspath dv/model)" >/dev/null
	$(BUILD)/mci/$*/Vids_mci_tb +verilator+rand+reset+2 +verilator+seed+11
