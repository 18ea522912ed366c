# ============================================================================
# unit.mk : ids_ipr unit test, large and small builds
# ============================================================================

IPR_TB_DIR  := dv/tests/unit/ipr
IPR_SOURCES := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_mbinfo_if.sv \
               rtl/if/ids_resid_if.sv rtl/if/ids_pred_if.sv rtl/if/ids_recon_if.sv \
               rtl/if/ids_spill_if.sv rtl/common/ids_fifo.sv rtl/common/ids_ram_1r1w.sv \
               rtl/common/ids_line_store.sv \
               $(shell cat rtl/ipr/ipr.f) dv/checkers/ids_ipr_chk.sv \
               $(IPR_TB_DIR)/tb_ipr.sv
IPR_MODEL   := $(BUILD)/streamgen/model/ids_model

.PHONY: test-ipr test-ipr-large test-ipr-small

test-ipr: test-ipr-large test-ipr-small

test-ipr-large test-ipr-small: test-ipr-%: $(BUILD)/unit/ipr_%/Vtb_ipr $(IPR_MODEL)
	$(BUILD)/unit/ipr_$*/Vtb_ipr $(if $(filter small,$*),+small)
	bash $(IPR_TB_DIR)/trace_test.sh $(BUILD)/unit/ipr_$*/Vtb_ipr $(IPR_MODEL) $(BUILD)/unit/ipr_trace_$* \
	  $(if $(filter small,$*),+small)

$(BUILD)/unit/ipr_%/Vtb_ipr: $(IPR_SOURCES) $(IPR_TB_DIR)/tb_ipr.cpp
	@mkdir -p $(dir $@)
	$(VERILATOR) --cc --exe --build --assert -j $(JOBS) -Wno-fatal \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O2" --top-module tb_ipr -GSMALL=$(if $(filter small,$*),1,0) \
	  --Mdir $(dir $@) -o Vtb_ipr $(IPR_SOURCES) $(IPR_TB_DIR)/tb_ipr.cpp

TEST_TARGETS += test-ipr
