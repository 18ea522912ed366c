#!/usr/bin/env bash
# ============================================================================
# run_top.sh : top-level test runner, streams, golden output, verdicts
# ============================================================================
set -u -o pipefail

sets=default
build=build/harness
jobs=3
only=""
list=dv/tests/top_tests.txt
limit=${IDS_TEST_LIMIT:-1800}
known=dv/tests/known_issues.txt
seeds=""
both_builds=0

while [ $# -gt 0 ]; do
  case "$1" in
    --set)   sets="$2"; shift 2 ;;
    --build) build="$2"; shift 2 ;;
    --jobs)  jobs="$2"; shift 2 ;;
    --only)  only="$2"; shift 2 ;;
    --one)   one="$2"; shift 2 ;;
    --seeds) seeds="${2//,/ }"; shift 2 ;;
    --both-builds) both_builds=1; shift ;;
    *) echo "run_top.sh: unknown option $1"; exit 2 ;;
  esac
done

# The plain and counting harness builds share one folder of x264 streams and
# golden decodes, so that a stream used by rows of both is made once.
streams="$(dirname "$build")/top-streams"
sgstreams="$(dirname "$build")/streamgen/streams"
logs="$build/logs"
mkdir -p "$streams" "$logs"

# ----------------------------------------------------------------------------
# One test: stream, golden decode, harness run, verdict line
# ----------------------------------------------------------------------------
run_one() {
  local name="$1" variant="$2" source="$3" size="$4" frames="$5" x264="$6"
  shift 6
  local key stream golden types log start result

  source="${source//SIZE/$size}"
  x264="${x264//@CASES@/$PWD/dv/tests/cases}"
  key=$(echo "$source|$frames|$x264|yuv420p" | md5sum | cut -c1-16)
  stream="$streams/$key.264"
  golden="$streams/$key.yuv"
  types="$streams/$key.types"
  log="$logs/$name.log"
  start=$(date +%s)

  # Project-made streams come from the stream generator's run, with the
  # golden output it checked (ffmpeg, or the model for damaged streams)
  if [[ "$source" == streamgen:* ]]; then
    stream="$sgstreams/${source#streamgen:}.264"
    golden="$sgstreams/${source#streamgen:}.expected.yuv"
    types="$streams/${source#streamgen:}.types"
    if [ ! -s "$stream" ] || [ ! -s "$golden" ]; then
      echo "FAIL $name: $stream or its expected output is missing (make streams-check)"
      return
    fi
    # Made once per stream, again only when the stream generator's run has
    # rewritten the stream
    (
      flock 9
      if [ ! -s "$types" ] || [ "$stream" -nt "$types" ]; then
        ffmpeg -nostdin -hide_banner -threads 1 -debug mb_type -i "$stream" -f null - 2> "$types.tmp"
        mv -f "$types.tmp" "$types"
      fi
    ) 9> "$types.lock"
  fi
  set -- "${@//@STREAMGEN@/$sgstreams}"

  # Streams are shared between tests, so one maker at a time per stream
  (
    flock 9
    if [ ! -s "$types" ]; then
      x264_args=()
      [ "$x264" != "-" ] && x264_args=(-x264-params "$x264")
      ffmpeg -nostdin -hide_banner -loglevel error -y -f lavfi -i "$source" -frames:v "$frames" \
        -pix_fmt yuv420p -c:v libx264 "${x264_args[@]}" -f h264 "$stream.tmp" &&
      ffmpeg -nostdin -hide_banner -loglevel error -y -i "$stream.tmp" -fps_mode passthrough \
        -f rawvideo -pix_fmt yuv420p "$golden" &&
      ffmpeg -nostdin -hide_banner -threads 1 -debug mb_type -i "$stream.tmp" -f null - 2> "$types.tmp" &&
      mv "$stream.tmp" "$stream" && mv "$types.tmp" "$types"
    fi
  ) 9> "$streams/$key.lock"
  if [ ! -s "$stream" ] || [ ! -s "$golden" ] || [ ! -s "$types" ]; then
    echo "FAIL $name: ffmpeg could not make the stream or its golden decode"
    return
  fi

  if [ ! -x "$build/$variant/Vids_top" ]; then
    echo "FAIL $name: harness binary $build/$variant/Vids_top missing"
    return
  fi
  timeout "$limit" "$build/$variant/Vids_top" --name "$name" --stream "$stream" \
    --golden "$golden" --mb-types "$types" "$@" > "$log" 2>&1
  result=$?
  [ $result -eq 124 ] && echo "FAIL $name: killed after $limit s" >> "$log"
  local verdict metrics
  verdict=$(grep -E "^(PASS|FAIL) " "$log" | tail -1)
  metrics=$(grep -E "^metrics:" "$log" | tail -1 | sed 's/^metrics: //')
  [ -z "$verdict" ] && verdict="FAIL $name: harness ended without a verdict (exit $result), see $log"
  local assertion
  assertion=$(grep -m1 -E "^(\[[0-9]+\] )?%Error" "$log")
  [ -n "$assertion" ] && verdict="$verdict: $assertion"
  [ $result -ne 0 ] && [ "${verdict#PASS}" != "$verdict" ] && verdict="FAIL $name: exit $result"
  echo "$verdict ($(( $(date +%s) - start )) s${metrics:+, $metrics})"
}

if [ -n "${one:-}" ]; then
  eval "run_one $one"
  exit 0
fi

# ----------------------------------------------------------------------------
# Selection and parallel run
# ----------------------------------------------------------------------------
# With --seeds every row runs once per seed, named NAME-sSEED, and with
# --both-builds also on the other build, named NAME-BUILD-sSEED. Rows without
# a simulation are left out of a sweep, and so is a row that differs from an
# earlier one only in its seed or build. A row runs on the small build only up
# to its width limit, and a row that aims stalls or errors at spill traffic
# only there.
selected=()
declare -A swept
add_row() {
  local name="$1" variant="$2" source="$3" size="$4" frames="$5" x264="$6" args="$7" cost=1000
  if [[ "$size" =~ ^([0-9]+)x([0-9]+)$ ]]; then
    cost=$(( (BASH_REMATCH[1] / 16) * (BASH_REMATCH[2] / 16) * frames ))
  fi
  [ "$variant" = small ] && cost=$((cost * 4))
  selected+=("$cost $(printf '%q ' "$name" "$variant" "$source" "$size" "$frames" "$x264") $args")
}
while read -r name set variant source size frames x264 args; do
  case "$name" in ''|\#*) continue ;; esac
  [[ ",$sets," == *",$set,"* ]] || continue
  [ -n "$only" ] && [[ ",$only," != *",$name,"* ]] && continue
  if [ -z "$seeds" ]; then
    add_row "$name" "$variant" "$source" "$size" "$frames" "$x264" "$args"
    continue
  fi
  [[ " $args " == *" --scenario host-only "* ]] && continue
  builds=$variant
  if [ $both_builds = 1 ]; then
    other=$([ "$variant" = large ] && echo small || echo large)
    width=0
    [[ "$size" =~ ^([0-9]+)x ]] && width=${BASH_REMATCH[1]}
    # Project-made streams carry their width in the SPS only
    if [[ "$source" == streamgen:* ]]; then
      width=$(ffprobe -v error -select_streams v:0 -show_entries stream=coded_width \
                -of csv=p=0 "$sgstreams/${source#streamgen:}.264" 2>/dev/null)
      # A missing stream keeps both builds, whose runs then fail on it
      [[ "$width" =~ ^[0-9]+$ ]] || width=1
    fi
    if [ "$other" = large ] && [[ " $args " != *" --stall "* ]] &&
       [[ " $args " != *" --inject-error spill"* ]]; then
      builds="$builds $other"
    elif [ "$other" = small ] && [ "$width" -gt 0 ] && [ "$width" -le 2048 ]; then
      builds="$builds $other"
    fi
  fi
  plain_args=$(sed -E 's/--seed [0-9]+//g; s/ +/ /g; s/ $//' <<< "$args")
  for build_name in $builds; do
    key="$build_name|$source|$size|$frames|$x264|$plain_args"
    [ -n "${swept[$key]:-}" ] && continue
    swept[$key]=1
    suffix=""
    [ "$build_name" != "$variant" ] && suffix="-$build_name"
    for seed in $seeds; do
      add_row "$name$suffix-s$seed" "$build_name" "$source" "$size" "$frames" "$x264" \
        "$args --seed $seed"
    done
  done
done < "$list"

# Longest first, so that the slowest tests do not start last
[ ${#selected[@]} -gt 0 ] && mapfile -t selected < <(printf '%s\n' "${selected[@]}" | sort -s -k1,1 -rn | cut -d' ' -f2-)

if [ ${#selected[@]} -eq 0 ]; then
  echo "no test selected"
  echo "0 passed, 1 failed"
  exit 1
fi

results="$logs/results.txt"
printf '%s\n' "${selected[@]}" |
  xargs -d '\n' -P "$jobs" -I{} "$0" --build "$build" --one "{}" | tee "$results.raw"

# ----------------------------------------------------------------------------
# Verdicts against the known-issues list
# ----------------------------------------------------------------------------
passed=0 failed=0 xfail=0 xpass=0
: > "$results"
while read -r line; do
  word=${line%% *}
  rest=${line#* }
  name=${rest%%[: ]*}
  listed=$(grep -E "^$name([[:space:]]|$)" "$known" 2>/dev/null | head -1)
  if [ "$word" = PASS ] && [ -n "$listed" ]; then
    xpass=$((xpass + 1)); echo "XPASS $rest" >> "$results"
  elif [ "$word" = PASS ]; then
    passed=$((passed + 1)); echo "$line" >> "$results"
  elif [ -n "$listed" ]; then
    xfail=$((xfail + 1)); echo "XFAIL $rest" >> "$results"
  else
    failed=$((failed + 1)); echo "$line" >> "$results"
  fi
done < <(grep -E "^(PASS|FAIL) " "$results.raw")

# ----------------------------------------------------------------------------
# Cover points summed over the selected tests
# ----------------------------------------------------------------------------
covers=$(for entry in "${selected[@]}"; do
           eval "set -- $entry"
           grep -h '^cover:' "$logs/$1.log" 2>/dev/null
         done | tr ' ' '\n' | grep = |
         awk -F= '{ sum[$1] += $2 } END { for (k in sum) print k "=" sum[k] }' | sort)
wanted=$(grep -vE '^(#|$)' dv/tests/cover_points.txt)
missing=$(for point in $wanted; do grep -q "^$point=" <<< "$covers" || echo "$point"; done)

echo
sort "$results"
echo "cover points hit: $(( $(wc -w <<< "$wanted") - $(wc -w <<< "$missing") )) of $(wc -w <<< "$wanted")"
[ -n "$missing" ] && echo "cover points not hit: $(echo $missing)"
echo "$passed passed, $failed failed, $xfail xfail, $xpass xpass"
[ $failed -eq 0 ]
