#!/usr/bin/env bash
# ============================================================================
# run.sh : run mutants on copies of the RTL against their tests
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."

TABLE=dv/mutants/mutants.tsv
OUT=$(realpath -m "${BUILD:-build}")/mutants
TEST_LOGS=$(realpath -m "${BUILD:-build}")/test
TIMEOUT=${MUTANT_TIMEOUT:-600}
PARALLEL=${MUTANT_PARALLEL:-3}

# Result line: id, unit, verdict, wall and processor seconds, note
report() {
  mkdir -p "$OUT/$1"
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$@" | tee "$OUT/$1/result"
}

# Group of make test in which every target given passed, on sources that have
# not changed since. run_targets.sh leaves one line per group, "GROUP RC WALL
# CPU", and groups join their targets with +.
passed_in_make_test() {
  local target rc_file group rc groups=""
  for target in "$@"; do
    local found=""
    for rc_file in "$TEST_LOGS"/*.rc; do
      [[ -f $rc_file ]] || continue
      read -r group rc _ < "$rc_file" || continue
      [[ "+$group+" == *"+$target+"* && $rc == 0 ]] || continue
      [[ -z $(find rtl dv include Makefile -newer "$rc_file" -print -quit) ]] || continue
      found=$group
    done
    [[ -n $found ]] || return 1
    [[ " $groups " == *" $found "* ]] || groups="${groups:+$groups }$found"
  done
  echo "$groups"
}

# Jobs are mutant ids and base:UNIT, the unmutated copy of a unit's tests.
# The unmutated tests are not run a second time when make test passed them on
# the same sources.
run_one() {
  local job=$1 id unit file line class operator old new test waiver
  if [[ $job == base:* ]]; then
    unit=${job#base:}
    id=base-$unit
    test=$(awk -F'\t' -v u="$unit" '$1 ~ /^M/ && $2 == u { print $9 }' "$TABLE" | sort -u | tr '\n' ' ')
    if [[ -z ${test// /} ]]; then
      report "$id" "$unit" no-rows 0s 0s "no row of the table names this unit"
      return
    fi
    local groups
    if groups=$(passed_in_make_test $test); then
      report "$id" "$unit" passed 0s 0s "passed in make test ($groups), not run again"
      return
    fi
  else
    IFS=$'\t' read -r id unit file line class operator old new test waiver \
      < <(awk -F'\t' -v id="$job" '$1 == id' "$TABLE")
    if [[ -z ${id:-} ]]; then
      report "$job" - unknown 0s 0s "not in the table"
      return
    fi
  fi

  # Copy of the sources, nothing of the real tree is written
  local copy=$OUT/$id note=""
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -a Makefile include rtl dv "$copy"/

  # Mutate the line, or the nearest line with the same text if it moved.
  # Spacing is ignored, the formatter realigns columns.
  if [[ $id == M* ]]; then
    local at
    at=$(perl -e '
      my ($file, $line, $old, $new) = @ARGV;
      open my $in, "<", $file or exit 3;
      my @lines = <$in>;
      close $in;
      my $squash = sub { (my $t = shift) =~ s/\s+/ /g; $t =~ s/^ | $//g; $t };
      my @hits = grep { $squash->($lines[$_]) eq $squash->($old) } 0 .. $#lines;
      exit 3 unless @hits;
      my ($at) = sort { abs($a + 1 - $line) <=> abs($b + 1 - $line) } @hits;
      my ($indent) = $lines[$at] =~ /^(\s*)/;
      $lines[$at] = "$indent$new\n";
      open my $out, ">", $file or exit 3;
      print $out @lines;
      print $at + 1;
    ' "$copy/$file" "$line" "$old" "$new")
    if [[ $? -ne 0 ]]; then
      report "$id" "$unit" line-gone 0s 0s "$file:$line"
      return
    fi
    [[ $at != "$line" ]] && note="moved to line $at"
  fi

  # Run the test on the copy, outside any calling make
  local rc result times wall user system
  times=$( { TIMEFORMAT='%0R %0U %0S'; time env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    timeout "$TIMEOUT" make -C "$copy" BUILD="$copy/build" JOBS=1 $test >"$copy/log" 2>&1; } 2>&1 )
  rc=$?
  read -r wall user system <<< "$times"

  # A build error or a wall-clock time-out is no kill. Verilator reports a
  # compile error with a column number, an assertion at run time without one.
  local built
  built=$(find "$copy/build" -type f -perm -u+x 2>/dev/null | head -n 1)
  if [[ $rc -eq 124 ]]; then
    result=timeout
  elif [[ -z $built ]] ||
    grep -qE "%Error(-[A-Z]+)?: [^ ]+:[0-9]+:[0-9]+:|%Error: (Exiting|Can't|Cannot)|\.(cpp|h):[0-9]+:[0-9]+: error:|No rule to make target" "$copy/log"; then
    result=no-build
  elif [[ $rc -eq 0 ]]; then
    result=$([[ $id == M* ]] && echo survived || echo passed)
  else
    result=$([[ $id == M* ]] && echo killed || echo failed)
  fi
  report "$id" "$unit" "$result" "${wall}s" "$((user + system))s" "$note"
}
export -f report run_one passed_in_make_test
export TABLE OUT TEST_LOGS TIMEOUT

# ----------------------------------------------------------------------------
# Job list
# ----------------------------------------------------------------------------
if [[ ${1:-} == --units ]]; then
  jobs=$(for unit in $2; do echo "base:$unit"; done
    awk -F'\t' -v units=" $2 " '$1 ~ /^M/ && index(units, " " $2 " ") { print $1 }' "$TABLE")
elif [[ $# -gt 0 ]]; then
  jobs=$*
else
  echo "usage: $0 --units \"UNIT...\" | ID..." >&2
  exit 2
fi

mkdir -p "$OUT"
for job in $jobs; do
  rm -f "$OUT/${job/base:/base-}/result"
done
echo $jobs | xargs -n 1 -P "$PARALLEL" bash -c 'run_one "$1"' _
for job in $jobs; do
  cat "$OUT/${job/base:/base-}/result" 2>/dev/null || printf '%s\t-\tmissing\t0s\t0s\t\n' "$job"
done | sort >"$OUT/results.tsv"
