# ============================================================================
# unit.mk : ids_mbp unit test against the C++ reference model
# ============================================================================

MBP_DIR   := dv/tests/unit/mbp
MBP_BUILD := $(BUILD)/unit/mbp
MBP_SRC   := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_rd_if.sv rtl/if/ids_wr_if.sv \
             rtl/if/ids_slice_if.sv rtl/if/ids_mbsyn_if.sv rtl/if/ids_nbctx_if.sv \
             rtl/if/ids_mbinfo_if.sv rtl/if/ids_dbfinfo_if.sv rtl/if/ids_mvpart_if.sv \
             rtl/if/ids_spill_if.sv rtl/common/ids_fifo.sv rtl/common/ids_ram_1r1w.sv \
             rtl/common/ids_line_store.sv \
             $(shell cat rtl/mbp/mbp.f) dv/checkers/ids_rd_if_chk.sv dv/checkers/ids_wr_if_chk.sv \
             dv/checkers/ids_mbp_chk.sv dv/checkers/ids_mbp_bind.sv dv/checkers/ids_line_store_chk.sv \
             dv/checkers/ids_mbp_out_chk.sv dv/checkers/ids_mbp_ctl_chk.sv \
             $(MBP_DIR)/ids_spill_model.sv \
             $(MBP_DIR)/ids_mbp_tb.sv
MBP_CPP   := $(MBP_DIR)/tb_mbp.cpp $(MBP_DIR)/mbp_model.cpp
MBP_MODEL := $(BUILD)/streamgen/model/ids_model

.PHONY: test-mbp test-mbp-large test-mbp-small

$(MBP_BUILD)/%/Vids_mbp_tb: $(MBP_SRC) $(MBP_CPP) $(MBP_DIR)/mbp_model.h
	@mkdir -p $(MBP_BUILD)/$*
	$(VERILATOR) --cc --exe --build -O2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module ids_mbp_tb -GSMALL=$$([ $* = large ] && echo 0 || echo 1) \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(CURDIR)/$(MBP_DIR)" --build-jobs $(JOBS) \
	  -Mdir $(MBP_BUILD)/$* $(MBP_SRC) $(addprefix $(CURDIR)/,$(MBP_CPP)) >$(MBP_BUILD)/$*.log 2>&1 \
	  || (tail -30 $(MBP_BUILD)/$*.log; exit 1)

# Each build's runs follow its own build, so that a failing large run stops
# a mutant's copy before the small build is made. In each build one run has
# pictures of 256 macroblock rows, whose picture end must pass before the
# next picture starts, and one spaces macroblock records as slow entropy
# decoding does, with reads answered after 200 cycles, so that the next
# co-located record waits staged behind the one in use. A third run ends B
# pictures while their co-located reads are still out, answered 6,000
# cycles late, half of them with an error, with requests held as ids_axi
# holds a reused AXI ID (and, in the small build, at three bursts open).
test-mbp: test-mbp-large test-mbp-small

test-mbp-large: $(MBP_BUILD)/large/Vids_mbp_tb $(MBP_MODEL)
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=1 +pictures=60 +max_width=24
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=2 +pictures=60 +max_width=6 +reset=15
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=4 +pictures=48 +max_width=20 +mbaff=100
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=9 +pictures=48 +max_width=24 +mbaff=30 +damage
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=13 +pictures=48 +max_width=24 +mbaff=30 +damage +hold_out
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=14 +pictures=12 +max_width=2 +height=256 +mbaff=50
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=15 +pictures=24 +min_width=8 +max_width=24 +perf +mb_interval=60
	$(MBP_BUILD)/large/Vids_mbp_tb +seed=21 +pictures=30 +min_width=8 +max_width=16 +col_end \
	  +read_latency=6000 +read_err=50 +axi_ids
	bash $(MBP_DIR)/trace_test.sh $(MBP_BUILD)/large/Vids_mbp_tb $(MBP_MODEL) $(MBP_BUILD)/trace_large all

test-mbp-small: $(MBP_BUILD)/small/Vids_mbp_tb $(MBP_MODEL)
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=3 +pictures=48 +max_width=16 +mbaff=30 +reset=10
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=7 +pictures=48 +max_width=16 +mbaff=30 +damage
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=8 +pictures=24 +min_width=17 +max_width=24 +mbaff=30 +damage
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=11 +pictures=48 +max_width=16 +mbaff=30 +damage +hold_out
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=12 +pictures=32 +min_width=17 +max_width=24 +mbaff=30 +damage +hold_out
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=16 +pictures=12 +max_width=2 +height=256 +mbaff=50
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=17 +pictures=24 +min_width=8 +max_width=24 +perf +mb_interval=120
	$(MBP_BUILD)/small/Vids_mbp_tb +seed=22 +pictures=30 +min_width=8 +max_width=16 +col_end \
	  +read_latency=6000 +read_err=50 +axi_ids +read_open=3
	bash $(MBP_DIR)/trace_test.sh $(MBP_BUILD)/small/Vids_mbp_tb $(MBP_MODEL) $(MBP_BUILD)/trace_small narrow

TEST_TARGETS += test-mbp

# test-mbp runs the reference model traces of x264 streams too. Streams
# wider than the 16-column window of the small build spill their line stores
# to a behavioural spill memory, and run as a test of their own. It and the
# hold test below use the small build of test-mbp, and make test runs the
# three targets in one make call, so that the build is made once.
.PHONY: test-mbp-trace-small-wide

test-mbp-trace-small-wide: $(MBP_BUILD)/small/Vids_mbp_tb $(MBP_MODEL)
	bash $(MBP_DIR)/trace_test.sh $(MBP_BUILD)/small/Vids_mbp_tb $(MBP_MODEL) $(MBP_BUILD)/trace_small_wide wide

TEST_TARGETS += test-mbp-trace-small-wide

# Held back end in spilling pictures, at two seeds that failed while the hold
# runs still sent the macroblocks of dropped slices
.PHONY: test-mbp-hold-spill

test-mbp-hold-spill: $(MBP_BUILD)/small/Vids_mbp_tb
	@status=0; \
	for seed in 20 29; do \
	  $(MBP_BUILD)/small/Vids_mbp_tb +seed=$$seed +pictures=32 +min_width=17 +max_width=24 \
	    +mbaff=30 +damage +hold_out || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-mbp-hold-spill
