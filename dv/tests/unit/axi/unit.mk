# ============================================================================
# unit.mk : ids_axi unit test, both builds
# ============================================================================

AXI_TB_DIR  := $(BUILD)/unit/axi
AXI_TB_SRCS := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_rd_if.sv \
               rtl/if/ids_wr_if.sv rtl/if/ids_pix_if.sv rtl/if/ids_spill_if.sv rtl/common/ids_fifo.sv \
               rtl/common/ids_ram_1r1w.sv -f rtl/axi/axi.f \
               dv/checkers/ids_rd_if_chk.sv dv/checkers/ids_wr_if_chk.sv \
               dv/checkers/ids_fifo_chk.sv dv/checkers/ids_fifo_bind.sv \
               dv/checkers/ids_axi_chk.sv dv/checkers/ids_axi_rd_chk.sv dv/checkers/ids_axi_bind.sv \
               dv/tests/unit/axi/ids_axi_tb.sv

.PHONY: test-unit-axi

test-unit-axi:
	@for b in large small; do \
	  small=$$([ $$b = small ] && echo 1 || echo 0); \
	  echo "ids_axi unit test, $$b build"; \
	  mkdir -p $(AXI_TB_DIR); $(VERILATOR) --cc --exe --build --assert -O2 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O2" --build-jobs $(JOBS) \
	    -Wno-fatal --top-module ids_axi_tb -GSMALL=$$small \
	    -Mdir $(AXI_TB_DIR)/$$b -o tb_axi $(AXI_TB_SRCS) \
	    $(CURDIR)/dv/tests/unit/axi/tb_axi.cpp >$(AXI_TB_DIR).$$b.log 2>&1 \
	    || { tail -40 $(AXI_TB_DIR).$$b.log; exit 1; }; \
	  $(AXI_TB_DIR)/$$b/tb_axi $$small || exit 1; \
	done

TEST_TARGETS += test-unit-axi
