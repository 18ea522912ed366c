# ============================================================================
# unit.mk : ids_cavlc against the testbench's slice data decoder
# ============================================================================

CAVLC_OBJ     := $(BUILD)/cavlc
CAVLC_STREAMS := $(CAVLC_OBJ)/streams
CAVLC_LEVELS  := $(CAVLC_OBJ)/stream_levels.txt
CAVLC_SRC     := rtl/ids_pkg.sv rtl/if/ids_pic_if.sv rtl/if/ids_bits_if.sv rtl/if/ids_mbsyn_if.sv \
                 rtl/if/ids_nbctx_if.sv rtl/if/ids_coef_if.sv $(shell cat rtl/cavlc/cavlc.f) \
                 dv/checkers/ids_cavlc_chk.sv dv/checkers/ids_cavlc_resid_chk.sv \
                 dv/tests/unit/cavlc/tb_cavlc_top.sv
CAVLC_CPP     := dv/tests/unit/cavlc/tb_cavlc.cpp dv/tests/unit/cavlc/cavlc_ref.cpp \
                 dv/tests/unit/cavlc/cavlc_gen.cpp dv/tests/unit/cavlc/h264_stream.cpp
CAVLC_MODEL   := $(abspath $(filter-out %ids_model_main.cpp,$(wildcard dv/model/*.cpp)))
FFMPEG        ?= ffmpeg
X264_SRC      := -f lavfi -i testsrc2=size=176x144:rate=25

TEST_TARGETS += test-cavlc

.PHONY: test-cavlc

$(CAVLC_OBJ)/Vtb_cavlc_top: $(CAVLC_SRC) $(CAVLC_CPP) dv/tests/unit/cavlc/cavlc_ref.h \
                            dv/tests/unit/cavlc/h264_stream.h
	@mkdir -p $(CAVLC_OBJ)
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) --assert \
	  -Mdir $(CAVLC_OBJ) --top-module tb_cavlc_top $(CAVLC_SRC) $(CAVLC_CPP) $(CAVLC_MODEL) \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath dv/tests/unit/cavlc)" \
	  >$(CAVLC_OBJ)/build.txt 2>&1 || { cat $(CAVLC_OBJ)/build.txt; exit 1; }

# Encoder streams: CAVLC High profile, frame pictures, several slices
$(CAVLC_STREAMS)/.done:
	@mkdir -p $(CAVLC_STREAMS)
	$(FFMPEG) -y -loglevel error $(X264_SRC) -frames:v 8 -c:v libx264 -profile:v high -coder 0 -qp 18 \
	  -x264-params slices=3:keyint=4:bframes=0 $(CAVLC_STREAMS)/ip_qp18.264
	$(FFMPEG) -y -loglevel error $(X264_SRC) -frames:v 12 -c:v libx264 -profile:v high -coder 0 -crf 24 \
	  -x264-params bframes=3:ref=3:weightp=2:keyint=12:b-pyramid=normal $(CAVLC_STREAMS)/ibbp_crf24.264
	$(FFMPEG) -y -loglevel error $(X264_SRC) -frames:v 3 -c:v libx264 -profile:v high -coder 0 -qp 2 \
	  -x264-params keyint=2:bframes=1 $(CAVLC_STREAMS)/low_qp2.264
	$(FFMPEG) -y -loglevel error $(X264_SRC) -frames:v 6 -c:v libx264 -profile:v main -coder 0 -qp 30 \
	  -x264-params bframes=2:direct=temporal:slices=2 $(CAVLC_STREAMS)/main_qp30.264
	@touch $@

test-cavlc: $(CAVLC_OBJ)/Vtb_cavlc_top $(CAVLC_STREAMS)/.done
	$(CAVLC_OBJ)/Vtb_cavlc_top +streams=$(CAVLC_STREAMS)

# Residual levels of the encoder streams for the ids_itq test
$(CAVLC_LEVELS): $(CAVLC_OBJ)/Vtb_cavlc_top $(CAVLC_STREAMS)/.done
	$(CAVLC_OBJ)/Vtb_cavlc_top +slices=0 +streams=$(CAVLC_STREAMS) +dump=$@.tmp >$(CAVLC_OBJ)/levels.txt
	mv $@.tmp $@
