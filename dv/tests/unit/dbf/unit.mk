# ============================================================================
# unit.mk : ids_dbf unit test, large and small builds
# ============================================================================

DBF_TB_DIR  := dv/tests/unit/dbf
DBF_SOURCES := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_dbfinfo_if.sv \
               rtl/if/ids_recon_if.sv rtl/if/ids_pix_if.sv \
               rtl/if/ids_spill_if.sv rtl/common/ids_fifo.sv rtl/common/ids_ram_1r1w.sv \
               rtl/common/ids_line_store.sv \
               $(shell cat rtl/dbf/dbf.f) dv/checkers/ids_dbf_chk.sv \
               $(DBF_TB_DIR)/tb_dbf.sv
DBF_MODEL   := $(BUILD)/streamgen/model/ids_model
DBF_SG      := $(BUILD)/streamgen/ids_streamgen

.PHONY: test-dbf test-dbf-large test-dbf-small

test-dbf: test-dbf-large test-dbf-small

# Random pictures against the bench's own frame model, then MBAFF and
# progressive pictures of x264 streams against the reference model's trace
test-dbf-large test-dbf-small: test-dbf-%: $(BUILD)/unit/dbf_%/Vtb_dbf $(DBF_MODEL) $(DBF_SG)
	$(BUILD)/unit/dbf_$*/Vtb_dbf $(if $(filter small,$*),+small)
	bash $(DBF_TB_DIR)/trace_test.sh $(BUILD)/unit/dbf_$*/Vtb_dbf $(DBF_MODEL) $(DBF_SG) \
	  $(BUILD)/unit/dbf_$*/trace $(if $(filter small,$*),+small)

$(BUILD)/unit/dbf_%/Vtb_dbf: $(DBF_SOURCES) $(DBF_TB_DIR)/tb_dbf.cpp
	@mkdir -p $(dir $@)
	$(VERILATOR) --cc --exe --build --assert -j $(JOBS) -Wno-fatal \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O2" --top-module tb_dbf -GSMALL=$(if $(filter small,$*),1,0) \
	  --Mdir $(dir $@) -o Vtb_dbf $(DBF_SOURCES) $(DBF_TB_DIR)/tb_dbf.cpp

TEST_TARGETS += test-dbf

# Thresholds of every QP pair and offset against the model's tables
DBF_THRESH_DIR := $(BUILD)/unit/dbf_thresh

.PHONY: test-dbf-thresh

test-dbf-thresh:
	@mkdir -p $(DBF_THRESH_DIR)
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) --assert -Wall -MAKEFLAGS "OPT_GLOBAL=-O2" \
	  -Mdir $(DBF_THRESH_DIR) --top-module ids_dbf_thresh rtl/dbf/ids_dbf_thresh.sv \
	  $(DBF_TB_DIR)/tb_dbf_thresh.cpp $(abspath dv/model/ids_tables.cpp) \
	  -CFLAGS "-I$(abspath dv/model) -std=c++17" >/dev/null
	$(DBF_THRESH_DIR)/Vids_dbf_thresh

TEST_TARGETS += test-dbf-thresh
