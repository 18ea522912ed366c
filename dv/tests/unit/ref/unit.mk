# ============================================================================
# unit.mk : reference cache test, large and small builds
# ============================================================================

REF_TB_SRC := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_mvpart_if.sv \
              rtl/if/ids_rd_if.sv rtl/if/ids_refpix_if.sv rtl/common/ids_fifo.sv \
              rtl/common/ids_ram_1r1w.sv $(shell cat rtl/ref/ref.f) \
              dv/checkers/ids_fifo_chk.sv dv/checkers/ids_fifo_bind.sv \
              dv/checkers/ids_ref_chk.sv dv/checkers/ids_ref_miss_chk.sv dv/checkers/ids_ref_lock_chk.sv \
              dv/tests/unit/ref/ids_ref_tb.sv

TEST_TARGETS += test-ref-large test-ref-small

.PHONY: test-ref-large test-ref-small
test-ref-large test-ref-small: test-ref-%:
	@mkdir -p $(BUILD)/ref/$*
	$(VERILATOR) --cc --exe --build --assert -O2 --build-jobs $(JOBS) --x-assign unique --x-initial unique \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  -Mdir $(BUILD)/ref/$* --top-module ids_ref_tb -GSMALL=$(if $(filter small,$*),1,0) \
	  $(REF_TB_SRC) dv/tests/unit/ref/tb_ref.cpp -CFLAGS "-std=c++17" >/dev/null
	$(BUILD)/ref/$*/Vids_ref_tb +verilator+rand+reset+2 +verilator+seed+11
