# ============================================================================
# unit.mk : ids_bsr unit test on x264 and project-made streams
# ============================================================================

BSR_DIR     := $(BUILD)/unit/bsr
BSR_STREAMS := $(BSR_DIR)/streams
BSR_BIN     := $(BSR_DIR)/obj/Vids_bsr_tb
BSR_FFMPEG  := ffmpeg -y -v error -f lavfi
BSR_X264    := -pix_fmt yuv420p -c:v libx264 -threads 1 -preset medium -f h264
BSR_SRCS    := $(shell sed -n 's/^-f //p;/^-f/!p' dv/tests/unit/bsr/bsr_tb.f) \
               $(wildcard rtl/bsr/*.sv) dv/tests/unit/bsr/tb_bsr.cpp dv/tests/unit/bsr/tb_h264.h

TEST_TARGETS += test-bsr

.PHONY: test-bsr

test-bsr: $(BSR_BIN) $(BSR_STREAMS)/done
	$(BSR_BIN) $(BSR_STREAMS)

$(BSR_BIN): $(BSR_SRCS)
	@mkdir -p $(BSR_DIR)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert -Wno-fatal \
	  --top-module ids_bsr_tb -f dv/tests/unit/bsr/bsr_tb.f \
	  dv/tests/unit/bsr/tb_bsr.cpp -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -CFLAGS "-I$(CURDIR)/dv/tests/unit/bsr" \
	  --Mdir $(BSR_DIR)/obj -o Vids_bsr_tb

# Streams are encoded at test time from lavfi sources
$(BSR_STREAMS)/done:
	@mkdir -p $(BSR_STREAMS)
	$(BSR_FFMPEG) -i testsrc=size=64x64:rate=25 -frames:v 8 $(BSR_X264) -bf 0 -refs 3 -coder 0 \
	  $(BSR_STREAMS)/cavlc_p.264
	$(BSR_FFMPEG) -i testsrc2=size=96x64:rate=25 -frames:v 12 $(BSR_X264) -bf 3 -refs 3 \
	  -x264-params b-pyramid=normal:weightb=1 $(BSR_STREAMS)/cabac_b.264
	$(BSR_FFMPEG) -i testsrc=size=64x64:rate=25 -frames:v 12 -vf fade=in:0:12 $(BSR_X264) -bf 0 \
	  -refs 3 -x264-params weightp=2:scenecut=0:keyint=60 $(BSR_STREAMS)/weightp.264
	$(BSR_FFMPEG) -i testsrc=size=64x64:rate=25 -frames:v 8 $(BSR_X264) -bf 1 -refs 2 \
	  -x264-params interlaced=1 $(BSR_STREAMS)/mbaff_b.264
	$(BSR_FFMPEG) -i testsrc2=size=128x96:rate=25 -frames:v 10 $(BSR_X264) -bf 2 -refs 4 \
	  -slices 3 -x264-params b-pyramid=normal:direct=temporal $(BSR_STREAMS)/slices_b.264
	@touch $@
