#!/bin/bash
# ============================================================================
# trace_test.sh : ids_dbf against reference model traces of x264 streams
# ============================================================================
# Usage: trace_test.sh TB_BINARY MODEL STREAMGEN WORK_DIR [+small]
set -u
tb=$1
model=$2
sg=$3
work=$4
build=${5:-}
root=$(cd "$(dirname "$0")/../../../.." && pwd)
edits=$root/dv/tests/cases/streamgen
mkdir -p "$work"
for tool in ffmpeg "$model" "$sg"; do
  command -v "$tool" >/dev/null || { echo "trace_test: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done

# name | lavfi source | width x height in macroblocks | frames | x264 options | edit file | required counts | budget
# The required counts name trace statistics that must not be zero, or with
# no_ in front, that must be zero. A row marked budget runs without stalls
# and fails when the stream's cycles per macroblock exceed the stage budget
# of the build (60 large, 240 small).
# Interleaving two frames into one makes moving areas look interlaced, so
# x264 codes them as field pairs beside frame pairs of the still background.
# The split counts are field pairs past the first column, whose left pair
# leaves by parity over the two macroblocks: all of them, beside a frame
# pair, with an intra top and an inter bottom macroblock, beside a left pair
# of another slice, and in the last pair row. With slice-max-mbs the slices
# start inside pair rows, so under deblock2 the left edge of a field pair
# goes unfiltered at a slice boundary.
mix="testsrc2=size=160x96:rate=50[a];testsrc=size=64x96:rate=50,scroll=h=0.05:v=0.03[b];[a][b]overlay=48:0"
cases=(
  "mbaff_cavlc_p|$mix,tinterlace=interleave_top|10x6|8|-coder 0 -qp 26 -bf 0 -refs 3 -x264-params interlaced=1||field frame beside under_frame parity"
  "mbaff_cabac_b|$mix,tinterlace=interleave_top|10x6|10|-coder 1 -qp 30 -bf 2 -refs 3 -x264-params interlaced=1:b-adapt=0||field frame beside under_frame split split_frame split_intra"
  "mbaff_life_cabac|life=s=128x64:mold=10:r=50:ratio=0.5:seed=7,tinterlace=interleave_top|8x4|8|-coder 1 -qp 28 -bf 1 -refs 3 -x264-params interlaced=1:b-adapt=0||field frame beside under_field under_frame"
  "mbaff_idc2_cabac|$mix,tinterlace=interleave_top|10x6|8|-coder 1 -qp 32 -bf 2 -refs 3 -x264-params interlaced=1:slices=3:b-adapt=0|deblock2|field beside idc2"
  "mbaff_modes_cavlc|life=s=128x128:mold=10:r=50:ratio=0.5:seed=7,tinterlace=interleave_top|8x8|8|-coder 0 -qp 34 -bf 1 -refs 2 -x264-params interlaced=1:slices=4:b-adapt=0|deblock_slices|field idc2"
  "progressive_cabac_b|testsrc2=size=176x144|11x9|6|-coder 1 -qp 28 -bf 2 -refs 2 -x264-params b-adapt=0:slices=2||"
  "mbaff_field_budget|testsrc2=size=160x96:rate=50,scroll=v=0.2:h=0.05,tinterlace=interleave_top|10x6|8|-coder 1 -qp 26 -bf 0 -refs 3 -x264-params interlaced=1||field no_frame split split_intra|budget"
  "mbaff_field_narrow|testsrc2=size=32x64:rate=50,scroll=v=0.2:h=0.05,tinterlace=interleave_top|2x4|8|-coder 1 -qp 26 -bf 0 -refs 3 -x264-params interlaced=1||field split split_last"
  "mbaff_field_one_column|testsrc2=size=16x64:rate=50,scroll=v=0.2,tinterlace=interleave_top|1x4|6|-coder 0 -qp 26 -bf 0 -refs 2 -x264-params interlaced=1||field no_split"
  "mbaff_field_one_pair_row|$mix,tinterlace=interleave_top,crop=160:32:0:32|10x2|8|-coder 1 -qp 28 -bf 1 -refs 2 -x264-params interlaced=1:b-adapt=0||field frame beside split split_frame split_last"
  "mbaff_midrow_slices_idc2|$mix,tinterlace=interleave_top|10x6|8|-coder 1 -qp 30 -bf 1 -refs 3 -x264-params interlaced=1:slice-max-mbs=6:b-adapt=0|deblock2|field frame beside idc2 split_slice"
  "mbaff_midrow_slices_modes|$mix,tinterlace=interleave_top|10x6|8|-coder 0 -qp 30 -bf 1 -refs 3 -x264-params interlaced=1:slice-max-mbs=6:b-adapt=0|deblock_slices|field frame beside idc2 split_slice"
)
budget=60
[ "$build" = "+small" ] && budget=240

declare -A stat_key=([field]=field [frame]=frame [beside]="other kind" [under_field]="frame under field" [under_frame]="field under frame"
  [idc2]="idc 2 pair edges" [parity]="parity-decided edges" [split]="split passes" [split_frame]="split beside frame"
  [split_intra]="split intra top" [split_slice]="split slice edge" [split_last]="split last row")

pass=0
fail=0
for c in "${cases[@]}"; do
  IFS='|' read -r name src size frames opts edit required measure <<< "$c"
  s=$work/$name
  w=${size%x*}
  h=${size#*x}
  raw=$s.264
  [ -n "$edit" ] && raw=$s.x264.264
  # shellcheck disable=SC2086
  if ! ffmpeg -v error -y -f lavfi -i "$src" -frames:v "$frames" -pix_fmt yuv420p -c:v libx264 $opts "$raw" ||
     { [ -n "$edit" ] && ! "$sg" rewrite "$edits/$edit.edits" "$raw" "$s.264"; } ||
     ! "$model" --trace "$s.trace" "$s.264" "$s.yuv" 2> "$s.model.log"; then
    echo "FAIL $name (stream or trace)"
    fail=$((fail + 1))
    continue
  fi
  budget_arg=""
  [ "$measure" = "budget" ] && budget_arg="+budget=$budget"
  # shellcheck disable=SC2086
  if ! "$tb" $build $budget_arg +trace="$s.trace" +width="$w" +height="$h" > "$s.log" 2>&1; then
    echo "FAIL $name (see $s.log)"
    grep -m 5 ERROR "$s.log"
    grep '^budget:' "$s.log"
    fail=$((fail + 1))
    continue
  fi
  stats=$(grep '^trace:' "$s.log")
  if [ -n "$budget_arg" ]; then
    if ! grep -q '^budget:' "$s.log"; then
      echo "FAIL $name (no budget figure in $s.log)"
      fail=$((fail + 1))
      continue
    fi
    stats="$stats; $(grep '^budget:' "$s.log")"
  fi
  missing=""
  for r in $required; do
    key=${r#no_}
    n=$(sed -n "s/.*[ (]\([0-9]*\) ${stat_key[$key]}.*/\1/p; s/.*${stat_key[$key]} \([0-9]*\).*/\1/p" <<< "$stats" | head -1)
    if [ "$key" != "$r" ]; then
      { [ -z "$n" ] || [ "$n" -ne 0 ]; } && missing="$missing $r"
    else
      { [ -z "$n" ] || [ "$n" -eq 0 ]; } && missing="$missing $r"
    fi
  done
  if [ -n "$missing" ]; then
    echo "FAIL $name (no case of:$missing) $stats"
    fail=$((fail + 1))
  else
    echo "PASS $name: $stats"
    pass=$((pass + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
