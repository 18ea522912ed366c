# ============================================================================
# unit.mk : ids_cabac tests against the reference model
# ============================================================================

CABAC_ENGINE_OBJ := $(BUILD)/cabac/engine
CABAC_ENGINE_SRC := rtl/cabac/ids_cabac_tables_pkg.sv rtl/cabac/ids_cabac_engine.sv \
                    dv/checkers/ids_cabac_engine_chk.sv
CABAC_MODEL_SRC  := $(abspath dv/model/ids_cabac.cpp dv/model/ids_tables.cpp)

TEST_TARGETS += test-cabac-engine

.PHONY: test-cabac-engine
test-cabac-engine:
	@mkdir -p $(CABAC_ENGINE_OBJ)
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) --assert -Wall -MAKEFLAGS "OPT_GLOBAL=-O2" \
	  -Mdir $(CABAC_ENGINE_OBJ) --top-module ids_cabac_engine \
	  $(CABAC_ENGINE_SRC) dv/tests/unit/cabac/tb_cabac_engine.cpp $(CABAC_MODEL_SRC) \
	  -CFLAGS "-I$(abspath dv/model) -std=c++17" >/dev/null
	$(CABAC_ENGINE_OBJ)/Vids_cabac_engine

# ----------------------------------------------------------------------------
# ids_cabac on x264 slices against the reference model trace
# ----------------------------------------------------------------------------
CABAC_DIR      := $(BUILD)/unit/cabac
CABAC_STREAMS  := $(CABAC_DIR)/streams
CABAC_MODEL    := $(BUILD)/streamgen/model/ids_model
CABAC_TB_F     := dv/tests/unit/cabac/cabac_tb.f
CABAC_CHK      := dv/checkers/ids_cabac_engine_chk.sv dv/checkers/ids_cabac_chk.sv \
                  dv/checkers/ids_cabac_bind.sv
CABAC_TB_SRCS  := $(shell cat $(CABAC_TB_F) rtl/cabac/cabac.f) $(CABAC_CHK) \
                  dv/tests/unit/cabac/ids_cabac_tb.sv dv/tests/unit/cabac/tb_cabac.cpp
CABAC_FFMPEG   := ffmpeg -y -v error -f lavfi
CABAC_X264     := -pix_fmt yuv420p -c:v libx264 -threads 1 -coder 1 -f h264

# MBAFF: rotating content woven into interlaced frames, so that x264 codes a
# mix of field and frame pairs
CABAC_ROT      := testsrc2=size=176x144:rate=50,rotate=a=t:c=gray
CABAC_IL       := -flags +ildct -x264-params interlaced=1

# name | lavfi source | frames | x264 options
CABAC_CASES := \
  "i22|testsrc2=size=176x144|3|-qp 22 -g 1 -x264-params ipratio=1" \
  "i22_4x4|mandelbrot=size=128x96|3|-qp 22 -g 1 -x264-params 8x8dct=0:ipratio=1" \
  "pcm|testsrc=size=128x64,noise=alls=100:allf=t|3|-qp 8 -g 1 -x264-params psy=0:subme=7" \
  "pcm_p|testsrc=size=128x64,noise=alls=100:allf=t|4|-qp 8 -g 4 -bf 0 -x264-params psy=0:subme=7" \
  "crf_b|testsrc2=size=176x144|10|-crf 24 -bf 2" \
  "p_noise|testsrc=size=176x144,noise=alls=25:allf=t|8|-qp 26 -bf 0 -refs 3" \
  "p_slices|testsrc2=size=176x144|6|-qp 28 -bf 0 -refs 2 -x264-params slices=4" \
  "b_spatial|testsrc2=size=176x144|10|-qp 26 -bf 2 -refs 3 -x264-params direct=spatial" \
  "b_temporal|mandelbrot=size=176x144,noise=alls=10:allf=t|10|-qp 24 -bf 3 -refs 3 -x264-params direct=temporal:b-pyramid=normal" \
  "b_weighted|testsrc2=size=176x144,fade=in:0:8|10|-qp 30 -bf 3 -refs 4 -x264-params weightb=1:weightp=2:b-pyramid=normal" \
  "mbaff_i|$(CABAC_ROT),interlace=scan=tff|4|-qp 22 -g 1 $(CABAC_IL):tff=1" \
  "mbaff_p|$(CABAC_ROT),interlace=scan=bff|8|-qp 26 -bf 0 -refs 2 $(CABAC_IL):bff=1" \
  "mbaff_b|$(CABAC_ROT),interlace=scan=tff|10|-qp 26 -bf 2 -refs 3 $(CABAC_IL):tff=1:direct=spatial:partitions=all" \
  "mbaff_slices|$(CABAC_ROT),interlace=scan=tff|10|-qp 30 -bf 2 $(CABAC_IL):tff=1:slices=3:direct=temporal:b-pyramid=normal" \
  "mbaff_noise|testsrc=size=176x144:rate=50,rotate=a=0.5*t:c=gray,noise=alls=15:allf=t,interlace=scan=tff|8|-qp 22 -bf 2 -refs 3 $(CABAC_IL):tff=1:8x8dct=0"

# Damaged copies: name | clean stream | damage | seed. The cut B slices end
# while a residual block is still completing, at the slot discard.
CABAC_ERROR_CASES := \
  "cut_i22|i22|cut|3" "cut_p|p_noise|cut|3" "cut_pcm|pcm|cut|3" \
  "cut_b|crf_b|cut|5" "cut_bs|b_spatial|cut|4" \
  "flip_i22|i22|flip|14" "flip_p|p_noise|flip|14" "flip_b|b_spatial|flip|14" \
  "flip_bt|b_temporal|flip|14" "flip_mbaff|mbaff_b|flip|14"

# Bins per cycle on QP 22 I slices, large build
CABAC_MIN_I_RATE := 1.5

TEST_TARGETS += test-cabac-init test-cabac test-cabac-small

.PHONY: test-cabac-init test-cabac test-cabac-small

# Context initialization, every model and QP
test-cabac-init:
	@mkdir -p $(CABAC_DIR)/init
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) --assert -Wall -Wno-UNUSEDPARAM -MAKEFLAGS "OPT_GLOBAL=-O2" \
	  -Mdir $(CABAC_DIR)/init --top-module ids_cabac_init \
	  rtl/cabac/ids_cabac_pkg.sv rtl/cabac/ids_cabac_init_rom.sv rtl/cabac/ids_cabac_init.sv \
	  dv/tests/unit/cabac/tb_cabac_init.cpp $(CABAC_MODEL_SRC) \
	  -CFLAGS "-I$(abspath dv/model) -std=c++17" >/dev/null
	$(CABAC_DIR)/init/Vids_cabac_init

test-cabac: $(CABAC_DIR)/obj/Vids_cabac_tb $(CABAC_STREAMS)/done
	@set -e; for c in $(CABAC_CASES); do \
	  name=$${c%%|*}; \
	  $(CABAC_DIR)/obj/Vids_cabac_tb $(CABAC_STREAMS)/$$name.264 $(CABAC_STREAMS)/$$name.trc \
	    --stall --seed 7 --label $$name; \
	done
	@set -e; for c in $(CABAC_ERROR_CASES); do \
	  name=$${c%%|*}; \
	  $(CABAC_DIR)/obj/Vids_cabac_tb $(CABAC_STREAMS)/$$name.264 $(CABAC_STREAMS)/$$name.trc \
	    --stall --errors --seed 5 --label $$name; \
	done
	@set -e; for c in "i22|30000" "pcm|20011" "b_spatial|51000"; do \
	  IFS='|' read -r name at <<< "$$c"; \
	  $(CABAC_DIR)/obj/Vids_cabac_tb $(CABAC_STREAMS)/$$name.264 $(CABAC_STREAMS)/$$name.trc \
	    --stall --seed 3 --reset $$at --label $$name-reset; \
	done
	$(CABAC_DIR)/obj/Vids_cabac_tb $(CABAC_STREAMS)/i22.264 $(CABAC_STREAMS)/i22.trc \
	  --label i22-throughput --min-i-rate $(CABAC_MIN_I_RATE)

# One bin a cycle
test-cabac-small: $(CABAC_DIR)/small/Vids_cabac_tb $(CABAC_STREAMS)/done
	@set -e; for name in i22 pcm p_slices b_spatial mbaff_b; do \
	  $(CABAC_DIR)/small/Vids_cabac_tb $(CABAC_STREAMS)/$$name.264 $(CABAC_STREAMS)/$$name.trc \
	    --stall --seed 11 --label small-$$name; \
	done

# The wrapper uses a part of the shared package and interfaces only
CABAC_VERILATE = $(VERILATOR) --cc --exe --build -O2 -j $(JOBS) --assert -Wall \
	  -Wno-UNUSEDSIGNAL -Wno-UNDRIVEN -Wno-UNUSEDPARAM \
	  --top-module ids_cabac_tb -f $(CABAC_TB_F) -f rtl/cabac/cabac.f $(CABAC_CHK) \
	  dv/tests/unit/cabac/ids_cabac_tb.sv dv/tests/unit/cabac/tb_cabac.cpp \
	  $(abspath dv/model/ids_bits.cpp) -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(abspath dv/model)"

$(CABAC_DIR)/obj/Vids_cabac_tb: $(CABAC_TB_SRCS) $(wildcard dv/model/*.cpp dv/model/*.h)
	@mkdir -p $(CABAC_DIR)/obj
	$(CABAC_VERILATE) --Mdir $(CABAC_DIR)/obj -o Vids_cabac_tb >/dev/null

$(CABAC_DIR)/small/Vids_cabac_tb: $(CABAC_TB_SRCS) $(wildcard dv/model/*.cpp dv/model/*.h)
	@mkdir -p $(CABAC_DIR)/small
	$(CABAC_VERILATE) -GSMALL=1 --Mdir $(CABAC_DIR)/small -o Vids_cabac_tb >/dev/null

# Streams are encoded at test time from lavfi sources
$(CABAC_STREAMS)/done: $(CABAC_MODEL) dv/tests/unit/cabac/cabac_damage.py dv/tests/unit/cabac/unit.mk
	@mkdir -p $(CABAC_STREAMS)
	@set -e; for c in $(CABAC_CASES); do \
	  IFS='|' read -r name src frames opts <<< "$$c"; \
	  $(CABAC_FFMPEG) -i "$$src" -frames:v $$frames $(CABAC_X264) $$opts $(CABAC_STREAMS)/$$name.264; \
	  $(CABAC_MODEL) --bins --trace $(CABAC_STREAMS)/$$name.trc $(CABAC_STREAMS)/$$name.264 \
	    $(CABAC_STREAMS)/$$name.yuv 2>/dev/null; \
	done
	@set -e; for c in $(CABAC_ERROR_CASES); do \
	  IFS='|' read -r name base mode seed <<< "$$c"; \
	  python3 dv/tests/unit/cabac/cabac_damage.py $(CABAC_STREAMS)/$$base.264 \
	    $(CABAC_STREAMS)/$$name.264 $$mode $$seed; \
	  $(CABAC_MODEL) --bins --trace $(CABAC_STREAMS)/$$name.trc $(CABAC_STREAMS)/$$name.264 \
	    $(CABAC_STREAMS)/$$name.yuv 2>/dev/null; \
	done
	@touch $@
