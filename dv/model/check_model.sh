#!/bin/bash
# ============================================================================
# check_model.sh : compare ids_model against ffmpeg on x264 streams
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/model}
streams=$build/streams
mkdir -p "$streams"
command -v ffmpeg >/dev/null || { echo "check_model: ffmpeg not found"; exit 1; }

# build, unless a built driver is given
model=${MODEL:-$build/ids_model}
if [ -z "${MODEL:-}" ]; then
  srcs=$(ls "$root"/dv/model/*.cpp | grep -v ids_streamgen)
  g++ -std=c++17 -O2 -Wall -o "$model" $srcs || { echo "check_model: build failed"; exit 1; }
fi
[ -x "$model" ] || { echo "check_model: $model not found"; exit 1; }

# custom quantization matrices
cat > "$build/custom.cqm" << 'CQM'
INTRA4X4_LUMA =
6,12,19,26,12,19,26,31,19,26,31,35,26,31,35,40
INTRA4X4_CHROMAU =
8,14,20,26,14,20,26,30,20,26,30,34,26,30,34,38
INTRA4X4_CHROMAV =
8,14,20,26,14,20,26,30,20,26,30,34,26,30,34,38
INTER4X4_LUMA =
10,14,20,24,14,20,24,27,20,24,27,30,24,27,30,34
INTER4X4_CHROMAU =
12,16,20,24,16,20,24,28,20,24,28,32,24,28,32,36
INTER4X4_CHROMAV =
12,16,20,24,16,20,24,28,20,24,28,32,24,28,32,36
INTRA8X8_LUMA =
6,10,13,16,18,23,25,27,10,11,16,18,23,25,27,29,13,16,18,23,25,27,29,31,16,18,23,25,27,29,31,33,18,23,25,27,29,31,33,36,23,25,27,29,31,33,36,38,25,27,29,31,33,36,38,40,27,29,31,33,36,38,40,42
INTER8X8_LUMA =
9,13,15,17,19,21,22,24,13,13,17,19,21,22,24,25,15,17,19,21,22,24,25,27,17,19,21,22,24,25,27,28,19,21,22,24,25,27,28,30,21,22,24,25,27,28,30,32,22,24,25,27,28,30,32,33,24,25,27,28,30,32,33,35
CQM

# name | lavfi source | frames | x264 options | checks
# The check "fields" requires both field and frame macroblock pairs in the
# model's trace of an MBAFF stream.
cases=(
  "i_cavlc_64|testsrc=size=64x64|3|-coder 0 -qp 26 -g 1 -x264-params 8x8dct=0"
  "i_cabac_64|testsrc2=size=64x64|3|-coder 1 -qp 22 -g 1 -x264-params 8x8dct=0"
  "i_cavlc_8x8|mandelbrot=size=96x64|3|-coder 0 -qp 24 -g 1"
  "i_cabac_8x8|mandelbrot=size=96x64|3|-coder 1 -qp 24 -g 1"
  "p1_cavlc_176|testsrc=size=176x144|8|-coder 0 -qp 28 -bf 0 -refs 1 -x264-params 8x8dct=0"
  "p3_cavlc_176|testsrc2=size=176x144|8|-coder 0 -qp 26 -bf 0 -refs 3"
  "p1_cabac_176|testsrc2=size=176x144|8|-coder 1 -qp 28 -bf 0 -refs 1 -x264-params 8x8dct=0"
  "p3_cabac_352|testsrc=size=352x288|6|-coder 1 -qp 24 -bf 0 -refs 3"
  "cqm_jvt|testsrc2=size=128x96|6|-coder 1 -qp 26 -bf 0 -x264-params cqm=jvt"
  "cqm_file|smptebars=size=128x96|6|-coder 0 -qp 26 -bf 0 -x264-params cqmfile=$build/custom.cqm"
  "constrained|testsrc=size=128x96|6|-coder 1 -qp 27 -bf 0 -x264-params constrained-intra=1"
  "slices4|testsrc2=size=176x144|6|-coder 1 -qp 25 -bf 0 -x264-params slices=4"
  "slices4_cavlc|testsrc=size=176x144|6|-coder 0 -qp 30 -bf 0 -x264-params slices=4"
  "deblock_off|mandelbrot=size=128x96|6|-coder 1 -qp 30 -bf 0 -x264-params deblock=-3,2"
  "no_deblock|testsrc2=size=128x96|6|-coder 0 -qp 29 -bf 0 -x264-params no-deblock=1"
  "wide_3840|testsrc2=size=3840x32|3|-coder 1 -qp 27 -bf 0 -refs 2"
  "noise_qp22|testsrc=size=128x96,noise=alls=20:allf=t|6|-coder 1 -qp 22 -bf 0 -refs 2"
  "weightp2|testsrc2=size=176x144,fade=in:0:6|8|-coder 1 -qp 26 -bf 0 -refs 3 -x264-params weightp=2"
  "b2_spatial|testsrc2=size=176x144|10|-coder 1 -qp 26 -bf 2 -refs 3 -x264-params direct=spatial"
  "b3_temporal|testsrc=size=176x144|10|-coder 1 -qp 28 -bf 3 -refs 3 -x264-params direct=temporal:b-pyramid=0"
  "b2_cavlc|testsrc2=size=128x96|10|-coder 0 -qp 27 -bf 2 -refs 2"
  "b3_weightb|testsrc2=size=176x144,fade=in:0:8|10|-coder 1 -qp 26 -bf 3 -x264-params weightb=1:b-pyramid=normal"
  "b_pyramid_352|testsrc2=size=352x288|12|-coder 1 -qp 30 -bf 3 -refs 4 -x264-params b-pyramid=normal:weightp=2:direct=auto"
  "p_noise_352|mandelbrot=size=352x288,noise=alls=12:allf=t|6|-coder 0 -qp 22 -bf 0 -refs 3"
  "b_temporal_cqm|smptebars=size=176x144,noise=alls=8:allf=t|10|-coder 0 -qp 28 -bf 2 -x264-params direct=temporal:cqm=jvt"
  "b_slices3|testsrc=size=176x144|10|-coder 1 -qp 24 -bf 2 -x264-params slices=3:deblock=2,-1"
  "idr_gop5|testsrc2=size=128x96|14|-coder 1 -qp 27 -bf 2 -g 5 -x264-params scenecut=0"
  "mbaff|testsrc2=size=176x144|6|-coder 1 -qp 26 -bf 2 -flags +ildct -x264-params interlaced=1:tff=1"
)

# MBAFF: rotating content woven into interlaced frames, so that x264 codes a
# mix of field and frame pairs
rot="testsrc2=size=176x144:rate=50,rotate=a=t:c=gray"
il="-flags +ildct -x264-params interlaced=1"
cases+=(
  "mbaff_p_cavlc|$rot,interlace=scan=tff|8|-coder 0 -qp 26 -bf 0 -refs 3 $il:tff=1|fields"
  "mbaff_p_cabac_4x4|$rot,interlace=scan=bff|8|-coder 1 -qp 26 -bf 0 -refs 2 $il:bff=1:8x8dct=0|fields"
  "mbaff_i_cavlc|$rot,interlace=scan=tff|4|-coder 0 -qp 22 -g 1 $il:tff=1|fields"
  "mbaff_i_cabac_4x4|$rot,interlace=scan=bff|4|-coder 1 -qp 22 -g 1 $il:bff=1:8x8dct=0|fields"
  "mbaff_b_spatial|$rot,interlace=scan=tff|10|-coder 1 -qp 26 -bf 2 -refs 3 $il:tff=1:direct=spatial:partitions=all|fields"
  "mbaff_b_temporal|$rot,interlace=scan=bff|10|-coder 1 -qp 26 -bf 3 -refs 3 $il:bff=1:direct=temporal:b-pyramid=0:partitions=all|fields"
  "mbaff_b_spatial_cavlc|$rot,interlace=scan=bff|10|-coder 0 -qp 27 -bf 2 -refs 2 $il:bff=1:direct=spatial|fields"
  "mbaff_b_temporal_cavlc_4x4|$rot,interlace=scan=tff|10|-coder 0 -qp 27 -bf 2 -refs 2 $il:tff=1:direct=temporal:8x8dct=0:partitions=all|fields"
  "mbaff_64|testsrc2=size=64x64:rate=50,rotate=a=4*t:c=gray,interlace=scan=tff|10|-coder 1 -qp 25 -bf 2 $il:tff=1|fields"
  "mbaff_64_cavlc|testsrc=size=64x64:rate=50,rotate=a=4*t:c=gray,interlace=scan=bff|10|-coder 0 -qp 25 -bf 2 $il:bff=1|fields"
  "mbaff_352|testsrc2=size=352x288:rate=50,rotate=a=0.7*t:c=gray,interlace=scan=tff|8|-coder 1 -qp 28 -bf 2 -refs 3 $il:tff=1:b-pyramid=normal|fields"
  "mbaff_352_cavlc|testsrc=size=352x288:rate=50,scroll=v=0.01:h=0.005,interlace=scan=bff|8|-coder 0 -qp 28 -bf 2 -refs 3 $il:bff=1:direct=temporal|fields"
  "mbaff_weightb|$rot,fade=in:0:16,interlace=scan=tff|10|-coder 1 -qp 26 -bf 3 $il:tff=1:weightb=1:b-pyramid=normal|fields"
  "mbaff_slices|$rot,interlace=scan=tff|10|-coder 1 -qp 30 -bf 2 $il:tff=1:slices=3:deblock=2,-1|fields"
  "mbaff_constrained|testsrc=size=176x144:rate=50,rotate=a=t:c=gray,interlace=scan=bff|8|-coder 0 -qp 28 -bf 2 $il:bff=1:constrained-intra=1|fields"
  "mbaff_noise|testsrc=size=176x144:rate=50,rotate=a=0.5*t:c=gray,noise=alls=15:allf=t,interlace=scan=tff|8|-coder 1 -qp 22 -bf 2 -refs 3 $il:tff=1|fields"
)

# The MBAFF streams of the top-level full set, with the same settings
top="testsrc2=size=176x144:rate=50,rotate=a=t:c=gray"
cases+=(
  "top_mbaff_cabac_spatial|$top,interlace=scan=tff|10|-x264-params interlaced=1:tff=1:bframes=2:ref=3:direct=spatial:weightb=1:weightp=0:partitions=all|fields"
  "top_mbaff_cabac_temporal|$top,interlace=scan=bff|10|-x264-params interlaced=1:bff=1:bframes=2:ref=3:direct=temporal:weightb=0:weightp=0:b-pyramid=0|fields"
  "top_mbaff_cavlc_spatial|$top,interlace=scan=bff|10|-x264-params cabac=0:interlaced=1:bff=1:bframes=2:ref=2:direct=spatial:weightb=1:weightp=0:slices=3|fields"
  "top_mbaff_cavlc_temporal|$top,interlace=scan=tff|10|-x264-params cabac=0:interlaced=1:tff=1:bframes=2:ref=2:direct=temporal:weightp=0:8x8dct=0:partitions=all|fields"
  "top_mbaff_cip|testsrc=size=176x144:rate=50,rotate=a=t:c=gray,interlace=scan=bff|8|-x264-params cabac=0:interlaced=1:bff=1:bframes=2:weightp=0:constrained-intra=1|fields"
  "top_mbaff_slices_idc|$top,interlace=scan=tff|10|-x264-params interlaced=1:tff=1:bframes=2:weightp=0:slices=3:deblock=2,-1|fields"
  "top_mbaff_64|testsrc2=size=64x64:rate=50,rotate=a=4*t:c=gray,interlace=scan=tff|10|-x264-params interlaced=1:tff=1:bframes=2:weightp=0|fields"
  "top_mbaff_256|testsrc2=size=256x64:rate=50,rotate=a=t:c=gray,interlace=scan=bff|6|-x264-params interlaced=1:bff=1:bframes=2:weightp=0|fields"
  "top_mbaff_3840|testsrc2=size=3840x32:rate=50,scroll=h=0.01,interlace=scan=tff|3|-x264-params interlaced=1:tff=1:bframes=1:weightp=0"
  "top_mbaff_colocated_rows|$top,interlace=scan=tff|10|-x264-params interlaced=1:tff=1:bframes=3:ref=3:direct=auto:weightp=0:b-pyramid=0:partitions=all:subme=9|fields"
  "top_mbaff_colocated_spatial|$top,interlace=scan=bff|10|-x264-params interlaced=1:bff=1:bframes=3:ref=3:direct=spatial:weightp=0:b-pyramid=0:partitions=all:subme=9|fields"
  "top_mbaff_dbf_parity|$top,interlace=scan=bff|8|-x264-params interlaced=1:bff=1:bframes=0:ref=4:weightp=0:partitions=all|fields"
)

# First differing frame and macroblock of two I420 files
first_difference() {
  local a=$1 b=$2 w=$3 h=$4 off fs r x y
  off=$(cmp "$a" "$b" 2> /dev/null | sed -n 's/.*byte \([0-9]*\).*/\1/p')
  if [ -z "$off" ]; then
    echo "sizes $(stat -c %s "$a") and $(stat -c %s "$b")"
    return
  fi
  off=$((off - 1))
  fs=$((w * h * 3 / 2))
  r=$((off % fs))
  if [ "$r" -lt $((w * h)) ]; then
    x=$((r % w))
    y=$((r / w))
  else
    r=$(((r - w * h) % (w * h / 4)))
    x=$((r % (w / 2) * 2))
    y=$((r / (w / 2) * 2))
  fi
  echo "frame $((off / fs)), macroblock column $((x / 16)) row $((y / 16))"
}

pass=0
fail=0
for c in "${cases[@]}"; do
  IFS='|' read -r name src frames opts checks <<< "$c"
  s=$streams/$name
  size=$(echo "$src" | sed -n 's/.*size=\([0-9]*\)x\([0-9]*\).*/\1 \2/p')
  # shellcheck disable=SC2086
  if ! ffmpeg -nostdin -v error -y -f lavfi -i "$src" -frames:v "$frames" -pix_fmt yuv420p -c:v libx264 $opts "$s.264" ||
     ! ffmpeg -nostdin -v error -y -i "$s.264" -f rawvideo -pix_fmt yuv420p "$s.gold.yuv"; then
    echo "FAIL $name (stream generation)"
    fail=$((fail + 1))
    continue
  fi
  trace=()
  [ -n "$checks" ] && trace=(--trace "$s.trace")
  if ! "$model" ${trace[@]+"${trace[@]}"} "$s.264" "$s.yuv" 2> "$s.err" || ! grep -q ' 0 with errors$' "$s.err"; then
    echo "FAIL $name (model error, see $s.err)"
    fail=$((fail + 1))
    continue
  fi
  if ! cmp -s "$s.yuv" "$s.gold.yuv"; then
    # shellcheck disable=SC2086
    echo "FAIL $name (first difference in $(first_difference "$s.yuv" "$s.gold.yuv" $size))"
    fail=$((fail + 1))
    continue
  fi
  if [ "$checks" = fields ]; then
    field=$(grep -c '^PAIR .* field=1 ' "$s.trace")
    frame=$(grep -c '^PAIR .* field=0 ' "$s.trace")
    rm -f "$s.trace"
    if [ "$field" -eq 0 ] || [ "$frame" -eq 0 ]; then
      echo "FAIL $name (field macroblocks $field, frame macroblocks $frame)"
      fail=$((fail + 1))
      continue
    fi
  fi
  echo "PASS $name"
  pass=$((pass + 1))
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
