# ============================================================================
# unit.mk : CABAC engine test against the reference model's engine
# ============================================================================

CABAC_ENGINE_OBJ := $(BUILD)/cabac/engine
CABAC_ENGINE_SRC := rtl/cabac/ids_cabac_tables_pkg.sv rtl/cabac/ids_cabac_engine.sv \
                    dv/checkers/ids_cabac_engine_chk.sv
CABAC_MODEL_SRC  := $(abspath dv/model/ids_cabac.cpp dv/model/ids_tables.cpp)

TEST_TARGETS += test-cabac-engine

.PHONY: test-cabac-engine
test-cabac-engine:
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) --assert -Wall \
	  -Mdir $(CABAC_ENGINE_OBJ) --top-module ids_cabac_engine \
	  $(CABAC_ENGINE_SRC) dv/tests/unit/cabac/tb_cabac_engine.cpp $(CABAC_MODEL_SRC) \
	  -CFLAGS "-I$(abspath dv/model) -std=c++17" >/dev/null
	$(CABAC_ENGINE_OBJ)/Vids_cabac_engine
