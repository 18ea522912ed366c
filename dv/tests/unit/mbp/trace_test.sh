#!/bin/bash
# ============================================================================
# trace_test.sh : ids_mbp against reference model traces of x264 streams
# ============================================================================
# Usage: trace_test.sh TB_BINARY MODEL WORK_DIR [all|narrow|wide]
# narrow keeps the streams at most 16 macroblocks wide, wide the others.
set -u
tb=$1
model=$2
work=$3
select=${4:-all}
mkdir -p "$work"
for tool in ffmpeg "$model"; do
  command -v "$tool" >/dev/null || { echo "trace_test: $tool not found"; exit 1; }
done

# MBAFF: rotating content woven into interlaced frames gives a mix of field
# and frame pairs
rot="testsrc2=size"
il="-flags +ildct -x264-params interlaced=1"

# name | lavfi source | width x height in macroblocks | frames | x264 options
cases=(
  "p3_cavlc|testsrc2=size=176x144|11x9|8|-coder 0 -qp 26 -bf 0 -refs 3"
  "p3_weightp|testsrc2=size=176x144,fade=in:0:6|11x9|8|-coder 1 -qp 27 -bf 0 -refs 3 -x264-params weightp=2"
  "b_spatial|testsrc2=size=176x144|11x9|12|-coder 1 -qp 26 -bf 2 -refs 3 -x264-params direct=spatial:b-adapt=0:weightp=2"
  "b_temporal|testsrc=size=176x144|11x9|12|-coder 1 -qp 28 -bf 3 -refs 3 -x264-params direct=temporal:b-adapt=0:b-pyramid=0"
  "b_temporal_cavlc|smptebars=size=128x96,noise=alls=8:allf=t|8x6|10|-coder 0 -qp 30 -bf 2 -x264-params direct=temporal:b-adapt=0:slices=3"
  "b_pyramid|testsrc2=size=352x288|22x18|10|-coder 1 -qp 30 -bf 3 -refs 4 -x264-params b-pyramid=normal:b-adapt=0:direct=auto:weightp=2"
  "constrained|testsrc=size=128x96|8x6|8|-coder 1 -qp 24 -bf 2 -x264-params constrained-intra=1:b-adapt=0"
  "wide|testsrc2=size=1280x32|80x2|6|-coder 1 -qp 27 -bf 2 -refs 2 -x264-params b-adapt=0"
  "mbaff_b_spatial|$rot=176x160:rate=50,rotate=a=t:c=gray,interlace=scan=tff|11x10|10|-coder 1 -qp 26 -bf 2 -refs 3 $il:tff=1:direct=spatial:partitions=all:b-adapt=0"
  "mbaff_b_temporal|$rot=176x160:rate=50,rotate=a=t:c=gray,interlace=scan=bff|11x10|10|-coder 1 -qp 26 -bf 3 -refs 3 $il:bff=1:direct=temporal:b-pyramid=0:partitions=all:b-adapt=0"
  "mbaff_b_temporal_cavlc|$rot=128x96:rate=50,rotate=a=-t:c=gray,interlace=scan=tff|8x6|10|-coder 0 -qp 28 -bf 2 -refs 2 $il:tff=1:direct=temporal:b-adapt=0"
)

pass=0
fail=0
for c in "${cases[@]}"; do
  IFS='|' read -r name src size frames opts <<< "$c"
  s=$work/$name
  w=${size%x*}
  h=${size#*x}
  if [ "$select" = narrow ] && [ "$w" -gt 16 ]; then continue; fi
  if [ "$select" = wide ] && [ "$w" -le 16 ]; then continue; fi
  cabac=1
  case "$opts" in *"-coder 0"*) cabac=0 ;; esac
  # shellcheck disable=SC2086
  if ! ffmpeg -v error -y -f lavfi -i "$src" -frames:v "$frames" -pix_fmt yuv420p -c:v libx264 $opts "$s.264" ||
     ! "$model" --trace "$s.trace" "$s.264" "$s.yuv" 2> "$s.model.log"; then
    echo "FAIL $name (stream or trace)"
    fail=$((fail + 1))
    continue
  fi
  if "$tb" +trace="$s.trace" +width="$w" +height="$h" +cabac="$cabac" > "$s.log" 2>&1; then
    echo "PASS $name: $(grep 'reference trace' "$s.log")"
    pass=$((pass + 1))
  else
    echo "FAIL $name (see $s.log)"
    tail -5 "$s.log"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
