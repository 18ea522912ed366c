#!/bin/bash
# ============================================================================
# check_streams.sh : project-made streams against ffmpeg and the model
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/streamgen}
work=$build/streams
sg=${STREAMGEN:-$build/ids_streamgen}
model=${MODEL:-$build/model/ids_model}
edits=$root/dv/tests/cases/streamgen
known=${KNOWN_ISSUES:-$root/dv/tests/known_issues.txt}
jobs=${JOBS:-3}

# tools
for tool in ffmpeg "$sg" "$model"; do
  command -v "$tool" >/dev/null || { echo "check_streams: $tool not found (make streamgen-tools)"; echo "0 passed, 1 failed"; exit 1; }
done
rm -rf "$work"
mkdir -p "$work"

# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
# name | conf or err | lavfi source, or synth | frames | x264 options | edit file | checks
# A conforming stream must decode without messages and match ffmpeg byte for
# byte. An error stream's expected output is the model's decode. Checks are
# trace patterns (pattern=REGEX, several joined by &&), stream bytes
# (bytes=HEX), the exactly known first frame (known) or error expectations
# (error_pic, error_flags for all of a mask, error_any for one of a mask,
# intact_frames, conceal_qp for the QP of concealed macroblocks, status for a
# picture's flags, concealed macroblocks and slices decoded). Synthesized
# cases add their own. The check
# colocated_duplicate needs spatial direct macroblocks of B pictures over
# blocks of their co-located P picture that use a duplicate of reference 0
# with motion of at most one quarter sample. An edit cut:trunc or
# cut:corrupt damages the bottom macroblock of a field pair (ids_streamgen
# cut), whose position the model's trace gives. An edit frame:NAME changes
# the byte stream framing only (ids_streamgen frame, NAME.frame), keeping
# every NAL unit's payload.
B1="-bf 1 -refs 3 -x264-params weightp=0:b-pyramid=none:b-adapt=0:scenecut=0"
B2="-bf 2 -refs 2 -x264-params weightp=0:b-adapt=0:scenecut=0"
cases=(
  "deblock2_cavlc|conf|testsrc2=size=176x144|6|-coder 0 -qp 28 -bf 0 -x264-params slices=4|deblock2|pattern=disable_deblocking=2"
  "deblock2_cabac_b|conf|testsrc=size=176x144|8|-coder 1 -qp 30 -bf 2 -x264-params slices=3:b-adapt=0|deblock2|pattern=type=B .*disable_deblocking=2"
  "deblock_mixed|conf|testsrc2=size=176x144|8|-coder 1 -qp 32 -bf 2 -x264-params slices=3:b-adapt=0|deblock_mixed|pattern=disable_deblocking=1&&disable_deblocking=2 alpha_offset=6"
  "cabac_zero_words|conf|testsrc2=size=176x144|6|-coder 1 -qp 26 -bf 2 -x264-params slices=2:b-adapt=0|cabac_zero_words|bytes=000003000003000003"
  "pcm_cavlc|conf|synth||||known pattern=type=I_PCM&&type=P mb_type=3 cbp"
  "pcm_cabac|conf|synth||||known pattern=type=I_PCM&&type=P_Skip"
  "ltref_cavlc|conf|testsrc2=size=176x144|8|-coder 0 -qp 26 -bf 0 -refs 3 -x264-params weightp=0|ltref|pattern=MMCO op=3&&MMCO op=5&&idx=0 .*long_term=1"
  "ltref_cabac|conf|testsrc=size=176x144|8|-coder 1 -qp 26 -bf 0 -refs 3 -x264-params weightp=0|ltref|pattern=MMCO op=6&&REFMOD list=0 idc=2"
  "mmco5_mid|conf|testsrc2=size=176x144|8|-coder 0 -qp 26 -bf 0 -refs 1|mmco5_mid|pattern=MMCO op=5"
  "mmco3_temporal|conf|mandelbrot=size=176x144|9|-coder 1 -qp 26 $B1:direct=temporal|mmco3_temporal|pattern=REFLIST list=0 idx=0 .*long_term=1&&type=B_Skip"
  "listmod_temporal|conf|mandelbrot=size=176x144|9|-coder 1 -qp 26 $B1:direct=temporal:slices=2|listmod_slices|pattern=REFMOD list=1"
  "listmod_temporal_mbaff|conf|testsrc2=size=176x144:rate=50,rotate=a=t:c=gray,interlace=scan=tff|5|-coder 1 -qp 26 -flags +ildct $B1:direct=temporal:slices=5:interlaced=1:tff=1|listmod_alternate|pattern=REFMOD list=1&&PAIR .* field=1 &&type=B_Skip"
  "listmod_spatial|conf|testsrc2=size=176x144|9|-coder 0 -qp 26 $B1:direct=spatial:slices=2|listmod_slices|pattern=REFMOD list=1"
  "bipred_explicit_cabac|conf|testsrc2=size=176x144|10|-coder 1 -qp 26 $B2|explicit_bipred|pattern=WP list=1 idx=0 luma_flag=1"
  "bipred_explicit_cavlc|conf|mandelbrot=size=176x144|10|-coder 0 -qp 26 $B2|explicit_bipred|pattern=WPDENOM luma=7"
  "qp51_limit|conf|synth||||pattern=qpy=51"
  "mbaff_deblock2|conf|testsrc2=size=176x144:rate=50,rotate=a=t:c=gray,interlace=scan=tff|8|-coder 1 -qp 28 -bf 2 -flags +ildct -x264-params interlaced=1:tff=1:slices=4:b-adapt=0|deblock2|pattern=disable_deblocking=2&&PAIR .* field=1 &&PAIR .* field=0 "
  "deblock2_wide|conf|testsrc2=size=320x64|6|-coder 1 -qp 28 -bf 2 -x264-params slices=3:b-adapt=0|deblock2|pattern=disable_deblocking=2"
  "mbaff_deblock2_wide|conf|testsrc2=size=320x96:rate=50,rotate=a=t:c=gray,interlace=scan=tff|6|-coder 1 -qp 28 -bf 2 -flags +ildct -x264-params interlaced=1:tff=1:slices=4:b-adapt=0|deblock2|pattern=disable_deblocking=2&&PAIR .* field=1 &&PAIR .* field=0 "
  "mbaff_weighted|conf|testsrc2=size=176x144:rate=50,rotate=a=t:c=gray,interlace=scan=bff|8|-coder 1 -qp 26 -bf 2 -refs 2 -flags +ildct -x264-params interlaced=1:bff=1:b-adapt=0:weightp=0|mbaff_weighted|pattern=WPDENOM luma=7&&WPDENOM luma=0&&PAIR .* field=1 "
  "mbaff_mixed|conf|synth||||pattern=PAIR .* field=1 &&PAIR .* field=0 &&disable_deblocking=2"
  "far_mv_cavlc|conf|synth||||pattern=type=P "
  "far_mv_cabac|conf|synth||||pattern=type=P "
  "direct_poc0|conf|synth||||pattern=type=B_Skip&&long_term=1&&type=I_PCM"
  "direct_poc1|conf|synth||||pattern=type=B_Skip&&MMCO op=2&&MMCO op=4"
  "trunc_residual|err|synth||||"
  "trunc_mvd|err|synth||||"
  "overrun_skip|err|synth||||"
  "overrun_pcm_cavlc|err|synth||||"
  "overrun_pcm_cabac|err|synth||||"
  "cabac_end_early|err|synth||||"
  "conceal_equiv_cavlc|err|synth||||"
  "conceal_equiv_cabac|err|synth||||"
  "conceal_equiv_cavlc_idc2|err|synth||||"
  "conceal_equiv_cabac_idc2|err|synth||||"
  "qp51_overflow|err|synth||||"
  "missing_ref|err|synth||||"
  "nal_zero_run|err|synth||||"
  "conceal_qp|err|synth||||"
  "conceal_qp_head|err|synth||||"
  "conceal_qp_noref|err|synth||||"
  "corrupt_cavlc|err|testsrc2=size=176x144|6|-coder 0 -qp 26 -bf 0|corrupt_cavlc|error_pic=3 intact_frames=3"
  "corrupt_cabac|err|testsrc2=size=176x144|6|-coder 1 -qp 26 -bf 0|corrupt_cabac|error_pic=2 intact_frames=2"
  "trunc_cabac|err|testsrc=size=176x144|6|-coder 1 -qp 24 -bf 0 -x264-params slices=2|trunc_cabac|error_pic=2 error_flags=0x2 intact_frames=2"
  "slice_order|err|testsrc2=size=176x144|6|-coder 0 -qp 28 -bf 0 -x264-params slices=4|slice_order|error_pic=2 error_flags=0x90 intact_frames=2"
  "slice_order_cabac|err|testsrc2=size=176x144|6|-coder 1 -qp 28 -bf 0 -x264-params slices=4|slice_order|error_pic=2 error_flags=0x90 intact_frames=2"
  "slice_order_tail|err|testsrc2=size=176x144|6|-coder 0 -qp 28 -bf 0 -x264-params slices=4|slice_order_tail|error_pic=0 error_flags=0x90"
  "no_reference|err|testsrc2=size=176x144|5|-coder 0 -qp 28 -bf 0|no_reference|error_pic=0 error_flags=0x40"
  "no_reference_slices|err|testsrc2=size=176x144|5|-coder 1 -qp 28 -bf 0 -x264-params slices=4|no_reference_slices|error_pic=0 error_flags=0x40"
  "cabac_slice_drop|err|testsrc2=size=128x96|9|-coder 1 -qp 26 -bf 2 -refs 2 -g 4 -x264-params slices=3:b-adapt=0:scenecut=0|cabac_slice_drop|error_pic=4 error_flags=0x90 intact_frames=1"
  "slice_leap_cavlc|err|testsrc2=size=192x112|5|-coder 0 -qp 28 -bf 0 -x264-params slice-max-mbs=16|slice_leap|error_pic=2 error_flags=0x92 error_mb=72 intact_frames=2"
  "slice_leap_cabac|err|testsrc2=size=192x112|5|-coder 1 -qp 28 -bf 0 -x264-params slice-max-mbs=16|slice_leap|error_pic=2 error_flags=0x92 error_mb=72 intact_frames=2"
  "dupref_spatial|conf|testsrc=size=128x96:rate=25,fade=in:0:12|12|-coder 1 -qp 28 -bf 2 -refs 3 -threads 1 -x264-params weightp=2:direct=spatial:b-adapt=0:scenecut=0||colocated_duplicate"
)

# Field pairs of vertically scrolled content woven into interlaced frames, in
# CAVLC P pictures, cut short or overwritten inside a bottom macroblock
F_MBAFF="testsrc2=size=160x96:rate=50,scroll=v=0.2:h=0.05,tinterlace=interleave_top"
F_MBAFF_X264="-coder 0 -qp 26 -bf 0 -refs 2 -threads 1 -flags +ildct -x264-params interlaced=1:weightp=0:scenecut=0"
cases+=("trunc_field_bottom|err|$F_MBAFF|4|$F_MBAFF_X264|cut:trunc|")
cases+=("corrupt_field_bottom|err|$F_MBAFF|4|$F_MBAFF_X264|cut:corrupt|")

# Pictures of 2x2 macroblocks, one slice per macroblock, whose slices come in
# the order 1, 3, 2, 0 or 0, 3, 2, 1 in I and P pictures. The slice of
# macroblock 3 decodes the last macroblock, and the two after it start below
# the decoding position and are dropped. The generator gives each picture's
# status from its own slice order.
for order in 1320 0321; do
  cases+=("tail_drop_${order}_cavlc|err|synth||||")
  cases+=("tail_drop_${order}_cabac|err|synth||||")
done

# Byte stream framing: trailing zero bytes, three- and four-byte start codes,
# filler and NAL units of ignored types between slices, zero runs at every
# offset, cabac_zero_words, and emulation prevention bytes in slice headers
# and slice data. The top-level rows hand each picture its whole access unit.
N_FRAME="-threads 1 -bf 0"
cases+=("nal_framing_cavlc|conf|testsrc2=size=96x64|6|$N_FRAME -coder 0 -qp 28 -g 3 -x264-params slices=3|frame:nal_framing|")
cases+=("nal_framing_cabac|conf|testsrc=size=96x64|6|-threads 1 -coder 1 -qp 26 -bf 2 -g 6 -x264-params slices=3:b-adapt=0|frame:nal_framing_cabac|")
cases+=("nal_ep_data|conf|testsrc2=size=128x64,noise=alls=60:allf=t|2|$N_FRAME -coder 0 -qp 2 -g 1 -x264-params slices=2|frame:nal_ep_data|")
cases+=("nal_ep_header|conf|testsrc2=size=64x64|16|$N_FRAME -coder 0 -qp 28 -refs 16 -x264-params weightp=1|frame:nal_ep_header|")

# Seeded damage of x264 streams (ids_streamgen damage): bit flips in slice
# data, truncation, dropped and repeated slices, a wrong first_mb_in_slice and
# a slice running past the picture, in pictures 1 and later. The seeds are
# chosen so that each entropy mode gets every kind, and flips and truncation
# in I, P and B slices. In CAVLC seed 46 a flip in a B slice turns an
# mb_skip_run into one that runs past the picture.
D_CAVLC="-coder 0 -qp 26 -bf 2 -refs 2 -g 4 -x264-params slices=3:b-adapt=0:scenecut=0"
D_CABAC="-coder 1 -qp 26 -bf 2 -refs 2 -g 4 -x264-params slices=3:b-adapt=0:scenecut=0"
for seed in 10 15 29 32 46; do
  cases+=("damage_cavlc_$seed|err|testsrc2=size=128x96|9|$D_CAVLC|damage:$seed:all|")
done
for seed in 15 16 34 37; do
  cases+=("damage_cabac_$seed|err|testsrc2=size=128x96|9|$D_CABAC|damage:$seed:all|")
done
# One kind at a time: flips and truncation in the last slices of B, P and I
# pictures
cases+=("damage_cabac_flip|err|testsrc2=size=128x96|9|$D_CABAC|damage:1:flip|")
cases+=("damage_cabac_trunc|err|testsrc2=size=128x96|9|$D_CABAC|damage:1:trunc|")
# MBAFF frames of mixed field and frame pairs
D_MBAFF_CABAC="-coder 1 -qp 26 -bf 2 -refs 2 -g 4 -flags +ildct -x264-params interlaced=1:tff=1:slices=3:b-adapt=0:scenecut=0"
for seed in 62 64; do
  cases+=("damage_mbaff_$seed|err|testsrc2=size=128x96:rate=50,rotate=a=t:c=gray,interlace=scan=tff|9|$D_MBAFF_CABAC|damage:$seed:all|")
done
# Pictures of 20 macroblock columns, so that the small build's line stores
# spill: every kind in both entropy modes, and MBAFF frames, whose slices
# start on pairs, with errors inside pairs. The outside and wrap kinds set
# first_mb_in_slice past the pairs of the picture, or 2^16 macroblocks past
# the slice's own address. The retry kind sends a copy of a slice that fails
# in its first macroblock ahead of the intact slice.
D_WIDE="-qp 26 -bf 2 -refs 2 -g 4 -x264-params slices=3:b-adapt=0:scenecut=0"
D_MBAFF="-qp 26 -bf 2 -refs 2 -g 4 -flags +ildct -x264-params slices=3:b-adapt=0:scenecut=0:interlaced=1"
S_MBAFF="testsrc2=size=320x96:rate=50,rotate=a=t:c=gray,interlace=scan"
cases+=("damage_wide_cavlc_4|err|testsrc2=size=320x64|9|-coder 0 $D_WIDE|damage:4:all|")
cases+=("damage_wide_cabac_3|err|testsrc2=size=320x64|9|-coder 1 $D_WIDE|damage:3:all|")
cases+=("damage_wide_gap|err|testsrc2=size=320x64|9|-coder 1 $D_WIDE|damage:4:drop,overrun|")
cases+=("damage_retry_cavlc|err|testsrc2=size=320x64|9|-coder 0 $D_WIDE|damage:3:retry|")
cases+=("damage_retry_cabac|err|testsrc2=size=320x64|9|-coder 1 $D_WIDE|damage:2:retry|")
cases+=("damage_wide_outside|err|testsrc2=size=320x64|9|-coder 0 $D_WIDE|damage:3:outside,wrap|")
cases+=("damage_mbaff_cabac_3|err|$S_MBAFF=tff|9|-coder 1 $D_MBAFF:tff=1|damage:3:all|")
cases+=("damage_mbaff_cavlc_7|err|$S_MBAFF=bff|9|-coder 0 $D_MBAFF:bff=1|damage:7:all|")
cases+=("damage_mbaff_temporal_4|err|$S_MBAFF=tff|9|-coder 1 $D_MBAFF:tff=1:direct=temporal|damage:4:all|")
cases+=("damage_mbaff_gap|err|$S_MBAFF=bff|9|-coder 0 $D_MBAFF:bff=1|damage:4:drop,overrun|")
cases+=("damage_retry_mbaff|err|$S_MBAFF=bff|9|-coder 0 $D_MBAFF:bff=1|damage:2:retry|")
cases+=("damage_mbaff_cabac_split|err|$S_MBAFF=tff|9|-coder 1 $D_MBAFF:tff=1|damage:3:flip,trunc|")
cases+=("damage_mbaff_outside|err|$S_MBAFF=tff|9|-coder 1 $D_MBAFF:tff=1|damage:3:outside,wrap|")
# The leap kind sends a copy of a slice moved forward, inside its own slice
# or past the next slice's start, and cut after its header, ahead of the
# intact slice. Every later slice that starts below the copy's address is
# dropped.
cases+=("damage_leap_cavlc_3|err|testsrc2=size=128x96|9|$D_CAVLC|damage:3:leap|")
cases+=("damage_leap_cabac_7|err|testsrc2=size=128x96|9|$D_CABAC|damage:7:leap|")
cases+=("damage_leap_wide_cavlc_7|err|testsrc2=size=320x64|9|-coder 0 $D_WIDE|damage:7:leap|")
cases+=("damage_leap_wide_cabac_3|err|testsrc2=size=320x64|9|-coder 1 $D_WIDE|damage:3:leap|")
cases+=("damage_leap_mbaff_cavlc_2|err|$S_MBAFF=bff|9|-coder 0 $D_MBAFF:bff=1|damage:2:leap|")
cases+=("damage_leap_mbaff_cabac_9|err|$S_MBAFF=tff|9|-coder 1 $D_MBAFF:tff=1|damage:9:leap|")

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
# Picture size in samples from the SPS
frame_size() {
  "$sg" dump "$1" | awk '/^SPS/ { split($4, d, "x"); print d[1] * 16, d[2] * 16; exit }'
}

# Decodes a conforming stream with both decoders and compares them
decode_conforming() {
  local s=$1 w=$2 h=$3
  # ffmpeg's SIMD bi-prediction with a weight denominator of 7 differs from
  # its own C code in MBAFF B slices, so the golden decode uses the C code
  ffmpeg -v error -cpuflags 0 -y -i "$s.264" -f rawvideo -pix_fmt yuv420p "$s.ffmpeg.yuv" 2> "$s.ffmpeg.log" ||
    { echo "ffmpeg failed"; return 1; }
  [ -s "$s.ffmpeg.log" ] && { echo "ffmpeg reported: $(head -1 "$s.ffmpeg.log")"; return 1; }
  "$model" --trace "$s.trace" "$s.264" "$s.model.yuv" 2> "$s.model.log" || { echo "model failed"; return 1; }
  grep -q " 0 with errors" "$s.model.log" || { echo "model flagged errors: $(tail -1 "$s.model.log")"; return 1; }
  local diff
  diff=$("$sg" yuvdiff "$s.model.yuv" "$s.ffmpeg.yuv" "$w" "$h") || { echo "model and ffmpeg $diff"; return 1; }
  return 0
}

# Flags of picture n (decode order) from the trace
picture_flags() {
  awk -v n="$2" '/^PIC / { if (k++ == n) { sub("errors=", "", $5); print $5 } }' "$1"
}

# Spatial direct macroblocks of B pictures over co-located P blocks that use a
# duplicate of reference 0 with motion of at most one quarter sample, from
# the model's trace; fails when there are none
colocated_duplicate() {
  awk '
    /^SLICE / {
      type = ""; spatial = 0; col = -1
      for (i = 3; i <= NF; i++) {
        if ($i ~ /^type=/) type = substr($i, 6)
        if ($i ~ /^direct_spatial=/) spatial = substr($i, 16)
      }
      delete l0
    }
    /^REFLIST / {
      split($2, l, "="); split($3, x, "="); split($5, p, "=")
      if (l[2] == 0) l0[x[2]] = p[2]
      if (l[2] == 1 && x[2] == 0) col = p[2]
    }
    /^MBS / && type == "P" {
      for (i = 3; i <= NF; i++) {
        if ($i !~ /^l0=/) continue
        n = split(substr($i, 4), blk, ",")
        for (b = 1; b <= n; b++) {
          split(blk[b], v, ":")
          if (v[1] > 0 && (v[1] in l0) && l0[v[1]] == l0[0] && v[2] * v[2] <= 1 && v[3] * v[3] <= 1) {
            marked[$2] = 1; blocks++
          }
        }
      }
    }
    /^MB / && type == "B" && spatial == 1 && ($4 == "type=B_Skip" || $4 == "type=B_Direct_16x16") {
      if ((col, $2) in over) hits++
    }
    /^PIC / {
      split($2, id, "=")
      for (a in marked) over[id[2], a] = 1
      if (length(marked)) pictures++
      delete marked
    }
    END {
      printf "%d P pictures, %d duplicate blocks, %d direct macroblocks over them", pictures, blocks, hits
      exit hits == 0
    }' "$1"
}

# Status per picture in decode order for the top-level harness: model error
# flags, concealed macroblocks and slices decoded
picture_status() {
  awk '/^SLICE / { slices++ } /^CONCEAL / { concealed++ }
       /^PIC / { sub("errors=", "", $5); print "picture", $5, concealed + 0, slices + 0; slices = concealed = 0 }' "$1"
}

# ----------------------------------------------------------------------------
# One case; writes NAME.result
# ----------------------------------------------------------------------------
run_case() {
  local name kind src frames opts edit checks
  IFS='|' read -r name kind src frames opts edit checks <<< "$1"
  local s=$work/$name info="" w h reason="" note=""
  record_fail() { echo "FAIL $name ($*)" > "$s.result"; }

  # stream
  if [ "$src" = synth ]; then
    local known=""
    [[ " $checks " == *" known "* ]] && known=$s.known.yuv
    # shellcheck disable=SC2086
    info=$("$sg" synth "$name" "$s.264" $known) || { record_fail "generation"; return; }
  else
    # shellcheck disable=SC2086
    ffmpeg -v error -y -f lavfi -i "$src" -frames:v "$frames" -pix_fmt yuv420p -c:v libx264 $opts "$s.src.264" ||
      { record_fail "x264 encode"; return; }
    if [[ "$edit" == damage:* ]]; then
      IFS=: read -r _ seed kinds <<< "$edit"
      "$sg" damage "$seed" "$kinds" "$s.src.264" "$s.264" > "$s.damage.log" 2>&1 ||
        { record_fail "damage: $(head -1 "$s.damage.log")"; return; }
      info="intact_frames=1"
    elif [[ "$edit" == cut:* ]]; then
      "$model" --mb-bits --trace "$s.src.trace" "$s.src.264" "$s.src.yuv" 2> /dev/null ||
        { record_fail "model failed on the source"; return; }
      info=$("$sg" cut "${edit#cut:}" "$s.src.trace" "$s.src.264" "$s.264" 2> "$s.cut.log") ||
        { record_fail "cut: $(head -1 "$s.cut.log")"; return; }
      rm -f "$s.src.trace" "$s.src.yuv"
    elif [[ "$edit" == frame:* ]]; then
      "$sg" frame "$edits/${edit#frame:}.frame" "$s.src.264" "$s.264" > "$s.frame.log" 2>&1 ||
        { record_fail "frame: $(tail -1 "$s.frame.log")"; return; }
      note=$(cat "$s.frame.log")
    elif [ -z "$edit" ]; then
      cp "$s.src.264" "$s.264"
    else
      "$sg" rewrite "$edits/$edit.edits" "$s.src.264" "$s.264" 2> "$s.rewrite.log" ||
        { record_fail "rewrite: $(head -1 "$s.rewrite.log")"; return; }
    fi
  fi
  read -r w h <<< "$(frame_size "$s.264")"
  [ -n "$w" ] || { record_fail "no SPS"; return; }

  # conforming streams
  if [ "$kind" = conf ]; then
    reason=$(decode_conforming "$s" "$w" "$h") || { record_fail "$reason"; return; }
    # A framing edit must leave every decoded frame as it was
    if [[ "$edit" == frame:* ]]; then
      ffmpeg -v error -cpuflags 0 -y -i "$s.src.264" -f rawvideo -pix_fmt yuv420p "$s.src.yuv" ||
        { record_fail "ffmpeg failed on the source"; return; }
      cmp -s "$s.src.yuv" "$s.ffmpeg.yuv" || { record_fail "framing changed the decoded frames"; return; }
      rm -f "$s.src.yuv"
    fi
    cp "$s.ffmpeg.yuv" "$s.expected.yuv"
    for check in $checks; do
      case $check in
        known)
          cmp -s -n "$(stat -c %s "$s.known.yuv")" "$s.known.yuv" "$s.ffmpeg.yuv" ||
            { record_fail "first frame differs from the coded samples"; return; } ;;
        bytes=*)
          od -An -tx1 -v "$s.264" | tr -s ' \n' '  ' | grep -q " $(sed 's/\(..\)/\1 /g' <<< "${check#bytes=}")" ||
            { record_fail "stream lacks ${check#bytes=}"; return; } ;;
        colocated_duplicate)
          note=$(colocated_duplicate "$s.trace") || { record_fail "no spatial direct cover of a duplicate: $note"; return; } ;;
      esac
    done
    if [[ "$checks" == *pattern=* ]]; then
      local patterns=${checks#*pattern=} p
      while [ -n "$patterns" ]; do
        p=${patterns%%&&*}
        grep -q -- "$p" "$s.trace" || { record_fail "trace lacks '$p'"; return; }
        [ "$p" = "$patterns" ] && break
        patterns=${patterns#*&&}
      done
    fi
    echo "PASS $name (matches ffmpeg${note:+; $note})" > "$s.result"
    rm -f "$s.trace"
    return
  fi

  # error streams: expectations from the table and from the generator
  local error_pic="" error_flags="" error_any="" error_mb="" full="" intact_frames=0 regions=() qps=() statuses=()
  for kv in $checks $info; do
    case $kv in
      error_pic=*) error_pic=${kv#*=} ;;
      error_flags=*) error_flags=${kv#*=} ;;
      error_any=*) error_any=${kv#*=} ;;
      error_mb=*) error_mb=${kv#*=} ;;
      full=*) full=${kv#*=} ;;
      intact_frames=*) intact_frames=${kv#*=} ;;
      intact=* | conceal=*) regions+=("$kv") ;;
      conceal_qp=*) qps+=("${kv#*=}") ;;
      status=*) statuses+=("${kv#*=}") ;;
    esac
  done

  # reference decode of the undamaged stream
  local f=$s.full
  if [ "$src" = synth ]; then
    if [ -n "$full" ]; then
      "$sg" synth "$full" "$f.264" > /dev/null || { record_fail "generation of $full"; return; }
      reason=$(decode_conforming "$f" "$w" "$h") || { record_fail "$full is not conforming: $reason"; return; }
    fi
  else
    cp "$s.src.264" "$f.264"
    reason=$(decode_conforming "$f" "$w" "$h") || { record_fail "source is not conforming: $reason"; return; }
  fi

  # model decode, which is the expected output
  "$model" --trace "$s.trace" "$s.264" "$s.model.yuv" 2> "$s.model.log" || { record_fail "model failed"; return; }
  cp "$s.model.yuv" "$s.expected.yuv"
  picture_status "$s.trace" > "$s.status"
  local pictures pics
  pictures=$("$sg" dump "$s.264" | grep -c '^SLICE.* slice=0 ')
  pics=$(grep -c '^PIC ' "$s.trace")
  [ "$pics" -eq "$pictures" ] || { record_fail "model decoded $pics of $pictures pictures"; return; }

  # flags: clear before the damaged picture, the expected class in it
  local k flags
  for ((k = 0; k < error_pic; k++)); do
    flags=$(picture_flags "$s.trace" "$k")
    [ "$flags" = 0x0 ] || { record_fail "picture $k flagged $flags"; return; }
  done
  if [ -z "$error_pic" ]; then
    for ((k = 0; k < intact_frames; k++)); do
      flags=$(picture_flags "$s.trace" "$k")
      [ "$flags" = 0x0 ] || { record_fail "picture $k flagged $flags"; return; }
    done
    flags=$(awk '{ print $2 }' "$s.status" | sort -u | tr '\n' ' ')
  else
    flags=$(picture_flags "$s.trace" "$error_pic")
    [ "$flags" != 0x0 ] || { record_fail "picture $error_pic not flagged"; return; }
  fi
  if [ -n "$error_flags" ] && (((flags & error_flags) != error_flags)); then
    record_fail "picture $error_pic flagged $flags, expected $error_flags"
    return
  fi
  if [ -n "$error_any" ] && (((flags & error_any) == 0)); then
    record_fail "picture $error_pic flagged $flags, expected one of $error_any"
    return
  fi
  if [ -n "$error_mb" ]; then
    awk -v n="$error_pic" '/^PIC /{k++} /^ERR slice=/ && k == n {print; exit}' "$s.trace" |
      grep -q " mb=$error_mb " || { record_fail "first error of picture $error_pic is not at macroblock $error_mb"; return; }
  fi

  # Model status of a picture PIC:FLAGS:CONCEALED:SLICES
  for spec in "${statuses[@]}"; do
    local pic want_flags want_concealed want_slices got_flags got_concealed got_slices
    IFS=: read -r pic want_flags want_concealed want_slices <<< "$spec"
    read -r got_flags got_concealed got_slices <<< "$(awk -v n="$pic" 'NR == n + 1 { print $2, $3, $4 }' "$s.status")"
    if [ -z "$got_slices" ] || ((got_flags != want_flags || got_concealed != want_concealed || got_slices != want_slices)); then
      record_fail "picture $pic: model flags ${got_flags:-none}, ${got_concealed:-no} concealed, ${got_slices:-no} slices; expected $want_flags, $want_concealed, $want_slices"
      return
    fi
  done

  # QP of the concealed macroblocks PIC:FIRST:END:QP, each one concealed
  for spec in "${qps[@]}"; do
    local pic qp_first qp_end qp counts total wrong
    IFS=: read -r pic qp_first qp_end qp <<< "$spec"
    counts=$(awk -v n="$pic" -v f="$qp_first" -v e="$qp_end" -v q="qp=$qp" '
      /^PIC / { k++ }
      /^CONCEAL / && k == n && $2 >= f && $2 < e { total++; if ($3 != q) wrong++ }
      END { print total + 0, wrong + 0 }' "$s.trace")
    read -r total wrong <<< "$counts"
    if [ "$total" -ne $((qp_end - qp_first)) ] || [ "$wrong" -ne 0 ]; then
      record_fail "picture $pic, macroblocks $qp_first to $((qp_end - 1)): $total concealed, $wrong not at QP $qp"
      return
    fi
  done

  # undamaged frames and regions against ffmpeg's decode of the full stream
  local mbs=$(((w / 16) * (h / 16)))
  for ((k = 0; k < intact_frames; k++)); do
    reason=$("$sg" mbcmp "$s.model.yuv" "$k" "$f.ffmpeg.yuv" "$k" "$w" "$h" 0 "$mbs") ||
      { record_fail "frame $k: $reason"; return; }
  done
  for region in "${regions[@]}"; do
    local spec=${region#*=} pic first end ref
    IFS=: read -r pic first end ref <<< "$spec"
    [ -n "$ref" ] || ref=$pic
    reason=$("$sg" mbcmp "$s.model.yuv" "$pic" "$f.ffmpeg.yuv" "$ref" "$w" "$h" "$first" "$end") ||
      { record_fail "${region%%=*} $spec: $reason"; return; }
  done

  # ffmpeg's own concealment is only noted
  local note
  ffmpeg -v quiet -y -i "$s.264" -f rawvideo -pix_fmt yuv420p "$s.ffmpeg.yuv"
  note=$("$sg" yuvdiff "$s.model.yuv" "$s.ffmpeg.yuv" "$w" "$h")
  echo "PASS $name (flags $flags; ffmpeg $note)" > "$s.result"
  rm -f "$s.trace" "$f.trace"
}

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
"$sg" selftest || { echo "0 passed, 1 failed"; exit 1; }
for c in "${cases[@]}"; do
  run_case "$c" &
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
done
wait

# Verdicts; a case on the known-issues list counts as XFAIL or XPASS
pass=0
fail=0
xfail=0
xpass=0
for c in "${cases[@]}"; do
  name=${c%%|*}
  if [ -f "$work/$name.result" ]; then
    line=$(cat "$work/$name.result")
  else
    line="FAIL $name (no result)"
  fi
  listed=$(grep -E "^$name([[:space:]]|$)" "$known" 2>/dev/null | head -1)
  if [[ $line == PASS* ]] && [ -n "$listed" ]; then
    xpass=$((xpass + 1))
    line="XPASS ${line#PASS }"
  elif [[ $line == PASS* ]]; then
    pass=$((pass + 1))
  elif [ -n "$listed" ]; then
    xfail=$((xfail + 1))
    line="XFAIL ${line#FAIL }"
  else
    fail=$((fail + 1))
  fi
  echo "$line"
done
echo "$xfail known issues failed as listed, $xpass passed though listed"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
