#!/usr/bin/env bash
# ============================================================================
# run_targets.sh : runs make test targets, verdict per target and in total
# ============================================================================
# Usage: run_targets.sh BUILD PARALLEL JOBS target...
# Targets joined by + share a build and run in one make call, in order.
# A target named in dv/tests/known_issues.txt that fails is reported as
# XFAIL and does not fail the run. One that passes is reported as XPASS.
set -u -o pipefail

build="$1"
parallel="$2"
jobs="$3"
shift 3
logs="$build/test"
known=dv/tests/known_issues.txt
mkdir -p "$logs"

run_one() {
  local target="$1" start rc
  start=$(date +%s)
  make -k --no-print-directory BUILD="$build" JOBS="$jobs" ${target//+/ } > "$logs/$target.log" 2>&1
  rc=$?
  echo "$target $rc $(( $(date +%s) - start ))" > "$logs/$target.rc"
}
export -f run_one
export build jobs logs

printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_one {}'

passed=0 failed=0 xfail=0 xpass=0
for target in "$@"; do
  read -r _ rc secs < "$logs/$target.rc" || { rc=1; secs=0; }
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
  printf '%-6s %-34s %5ss  %s\n' "$verdict" "$target" "$secs" "$logs/$target.log"
done

echo "test: $passed passed, $failed failed, $xfail xfail, $xpass xpass"
[ "$failed" = 0 ]
