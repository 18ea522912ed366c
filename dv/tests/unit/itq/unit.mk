# ============================================================================
# unit.mk : ids_itq against the testbench's transform model, both builds
# ============================================================================

ITQ_OBJ := $(BUILD)/itq
ITQ_MODEL := $(abspath $(filter-out %ids_model_main.cpp,$(wildcard dv/model/*.cpp)))
ITQ_SRC := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_coef_if.sv rtl/if/ids_mbinfo_if.sv \
           rtl/if/ids_resid_if.sv rtl/common/ids_fifo.sv rtl/common/ids_ram_1r1w.sv \
           $(shell cat rtl/itq/itq.f) \
           dv/checkers/ids_itq_chk.sv dv/checkers/ids_itq_scale_chk.sv \
           dv/checkers/ids_itq_idct4_chk.sv dv/checkers/ids_itq_idct8_chk.sv \
           dv/checkers/ids_itq_scale_lane_chk.sv dv/checkers/ids_itq_idct8_1d_chk.sv \
           dv/tests/unit/itq/tb_itq_top.sv

TEST_TARGETS += test-itq

.PHONY: test-itq test-itq-large test-itq-small

test-itq: test-itq-large test-itq-small

$(ITQ_OBJ)/%/Vtb_itq_top: $(ITQ_SRC) dv/tests/unit/itq/tb_itq.cpp $(ITQ_MODEL)
	@mkdir -p $(ITQ_OBJ)
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) --assert \
	  -Mdir $(ITQ_OBJ)/$* --top-module tb_itq_top -GSMALL=$(if $(filter small,$*),1,0) \
	  $(ITQ_SRC) dv/tests/unit/itq/tb_itq.cpp $(ITQ_MODEL) \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(abspath dv/model) -DITQ_SMALL=$(if $(filter small,$*),1,0)" \
	  >$(ITQ_OBJ)/$*.build.txt 2>&1 \
	  || { cat $(ITQ_OBJ)/$*.build.txt; exit 1; }

# Levels of the encoder streams, decoded by the CAVLC testbench's reference
test-itq-large test-itq-small: test-itq-%: $(ITQ_OBJ)/%/Vtb_itq_top $(CAVLC_LEVELS)
	$(ITQ_OBJ)/$*/Vtb_itq_top +stream=$(CAVLC_LEVELS)
