# ============================================================================
# unit.mk : ids_cmd unit test, both builds
# ============================================================================

CMD_TB_DIR  := $(BUILD)/unit/cmd
CMD_TB_SRCS := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_rd_if.sv rtl/if/ids_wr_if.sv \
               -f rtl/cmd/cmd.f dv/checkers/ids_rd_if_chk.sv dv/checkers/ids_wr_if_chk.sv \
               dv/checkers/ids_cmd_chk.sv dv/checkers/ids_cmd_bind.sv \
               dv/tests/unit/cmd/ids_cmd_tb.sv

.PHONY: test-unit-cmd

test-unit-cmd:
	@for b in large small; do \
	  small=$$([ $$b = small ] && echo 1 || echo 0); \
	  echo "ids_cmd unit test, $$b build"; \
	  mkdir -p $(CMD_TB_DIR); \
	  $(VERILATOR) --cc --exe --build --assert -O2 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O2" --build-jobs $(JOBS) \
	    -Wno-fatal --top-module ids_cmd_tb -GSMALL=$$small \
	    -Mdir $(CMD_TB_DIR)/$$b -o tb_cmd $(CMD_TB_SRCS) \
	    $(CURDIR)/dv/tests/unit/cmd/tb_cmd.cpp >$(CMD_TB_DIR).$$b.log 2>&1 \
	    || { tail -40 $(CMD_TB_DIR).$$b.log; exit 1; }; \
	  $(CMD_TB_DIR)/$$b/tb_cmd $$small || exit 1; \
	done

TEST_TARGETS += test-unit-cmd
