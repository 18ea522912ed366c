#!/usr/bin/env bash
# ============================================================================
# run_targets.sh : runs make test targets, verdict per target and in total
# ============================================================================
# Usage: run_targets.sh [--missing] BUILD PARALLEL JOBS target...
# Targets joined by + share a build and run in one make call, in order.
# A target named in dv/tests/known_issues.txt that fails is reported as
# XFAIL and does not fail the run. One that passes is reported as XPASS.
# With IDS_COV_DIR set, each target writes its coverage files to a folder of
# its own there. With --missing, a target that has a result and, under
# IDS_COV_DIR, a coverage folder from an earlier call is not run again.
set -u -o pipefail

missing=0
[ "${1:-}" = --missing ] && { missing=1; shift; }
build="$1"
parallel="$2"
jobs="$3"
shift 3
logs="$build/test"
known=dv/tests/known_issues.txt
mkdir -p "$logs"

# Wall and processor seconds (user and system) of the make call
run_one() {
  local target="$1" rc times
  if [ -n "${IDS_COV_DIR:-}" ]; then
    rm -rf "${IDS_COV_DIR:?}/$target"
    mkdir -p "$IDS_COV_DIR/$target"
    export IDS_COV_DIR="$IDS_COV_DIR/$target"
  fi
  times=$( { TIMEFORMAT='%0R %0U %0S'; time make -k --no-print-directory BUILD="$build" JOBS="$jobs" \
    ${target//+/ } > "$logs/$target.log" 2>&1; } 2>&1 )
  rc=$?
  read -r wall user system <<< "$times"
  echo "$target $rc $wall $((user + system))" > "$logs/$target.rc"
}
export -f run_one
export build jobs logs

todo=()
for target in "$@"; do
  if [ $missing = 1 ] && [ -f "$logs/$target.rc" ] &&
     { [ -z "${IDS_COV_DIR:-}" ] || [ -d "$IDS_COV_DIR/$target" ]; }; then
    continue
  fi
  rm -f "$logs/$target.rc"
  todo+=("$target")
done
[ ${#todo[@]} -gt 0 ] && printf '%s\n' "${todo[@]}" | xargs -P "$parallel" -I{} bash -c 'run_one {}'

passed=0 failed=0 xfail=0 xpass=0 total_cpu=0
for target in "$@"; do
  read -r _ rc secs cpu < "$logs/$target.rc" || { rc=1; secs=0; cpu=0; }
  total_cpu=$((total_cpu + ${cpu:-0}))
  listed=0
  awk -v t="$target" '$1 == t { found = 1 } END { exit !found }' "$known" && listed=1
  if [ "$rc" = 0 ] && [ $listed = 0 ]; then
    verdict=PASS; passed=$((passed + 1))
  elif [ "$rc" = 0 ]; then
    verdict=XPASS; xpass=$((xpass + 1))
  elif [ $listed = 1 ]; then
    verdict=XFAIL; xfail=$((xfail + 1))
  else
    verdict=FAIL; failed=$((failed + 1))
    tail -25 "$logs/$target.log" | sed "s/^/  $target: /"
  fi
  printf '%-6s %-34s %5ss %6s cpu-s  %s\n' "$verdict" "$target" "$secs" "${cpu:-0}" "$logs/$target.log"
done

echo "test: $passed passed, $failed failed, $xfail xfail, $xpass xpass, $total_cpu cpu-s"
[ "$failed" = 0 ]
