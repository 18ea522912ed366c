#!/bin/bash
# ============================================================================
# trace_test.sh : ids_ipr against reference model traces of x264 streams
# ============================================================================
# Usage: trace_test.sh TB_BINARY MODEL WORK_DIR [+small]
set -u
tb=$1
model=$2
work=$3
build_arg=${4:-}
mkdir -p "$work"
for tool in ffmpeg "$model"; do
  command -v "$tool" >/dev/null || { echo "trace_test: $tool not found"; exit 1; }
done

# name | lavfi source | width x height in macroblocks | frames | constrained intra | x264 options
# The interlaced sources weave two pictures of a 50 Hz source into one frame,
# so that x264 codes many pairs as field pairs. mbaff_constrained_left holds
# intra macroblocks whose left-dependent modes read samples of an inter
# macroblock, which the standard forbids. The specification decodes them with
# 128 in place of those samples, and the model follows it.
ilace=",tinterlace=mode=merge"
cases=(
  "frame_i8x8|testsrc2=size=176x128,noise=alls=12:allf=t|11x8|4|0|-coder 1 -qp 24 -bf 0 -g 2"
  "mbaff_cavlc_ip|testsrc=size=176x64:rate=50${ilace},noise=alls=10:allf=t|11x8|6|0|-coder 0 -qp 26 -bf 0 -g 3 -x264-params interlaced=1:8x8dct=0"
  "mbaff_cavlc_8x8|mandelbrot=size=128x48:rate=50${ilace},noise=alls=16:allf=t|8x6|6|0|-coder 0 -qp 22 -bf 0 -g 2 -x264-params interlaced=1:8x8dct=1"
  "mbaff_cabac_ibp|testsrc2=size=176x64:rate=50${ilace}|11x8|8|0|-coder 1 -qp 28 -bf 2 -g 4 -x264-params interlaced=1:b-adapt=0"
  "mbaff_cabac_8x8|testsrc=size=176x64:rate=50${ilace},noise=alls=12:allf=t|11x8|6|0|-coder 1 -qp 20 -bf 1 -g 2 -x264-params interlaced=1:8x8dct=1:b-adapt=0"
  "mbaff_constrained_cabac|life=size=176x64:rate=50:mold=10:ratio=0.5:seed=1${ilace},format=yuv420p|11x8|8|1|-coder 1 -qp 26 -bf 2 -g 4 -x264-params interlaced=1:constrained-intra=1:b-adapt=0"
  "mbaff_constrained_cavlc|testsrc=size=128x48:rate=50${ilace},noise=alls=10:allf=t|8x6|8|1|-coder 0 -qp 24 -bf 1 -g 3 -x264-params interlaced=1:constrained-intra=1:b-adapt=0"
  "mbaff_constrained_left|life=size=176x64:rate=50:mold=10:ratio=0.5:seed=1${ilace},format=yuv420p|11x8|12|1|-coder 0 -qp 26 -bf 2 -x264-params interlaced=1:constrained-intra=1"
  "mbaff_constrained_8x8|life=size=128x48:rate=50:mold=20:ratio=0.3:seed=2${ilace},format=yuv420p,noise=alls=6:allf=t|8x6|8|1|-coder 1 -qp 22 -bf 0 -g 4 -x264-params interlaced=1:constrained-intra=1:8x8dct=1"
)

pass=0
fail=0
for c in "${cases[@]}"; do
  IFS='|' read -r name src size frames constrained opts <<< "$c"
  s=$work/$name
  w=${size%x*}
  h=${size#*x}
  # shellcheck disable=SC2086
  if ! ffmpeg -v error -y -f lavfi -i "$src" -frames:v "$frames" -pix_fmt yuv420p -c:v libx264 $opts "$s.264" ||
     ! "$model" --trace "$s.trace" "$s.264" "$s.yuv" 2> "$s.model.log"; then
    echo "FAIL $name (stream or trace)"
    fail=$((fail + 1))
    continue
  fi
  # shellcheck disable=SC2086
  if "$tb" $build_arg +trace="$s.trace" +width="$w" +height="$h" +constrained="$constrained" > "$s.log" 2>&1; then
    echo "PASS $name: $(grep 'reference trace' "$s.log")"
    pass=$((pass + 1))
  else
    echo "FAIL $name (see $s.log)"
    tail -8 "$s.log"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
