#!/usr/bin/env bash
# ============================================================================
# netlists.sh : netlist list and revisions for gate-level runs
# ============================================================================
set -u -o pipefail

syn_dir="$1"
out_dir="$2"
mkdir -p "$out_dir"

status=0
top="$syn_dir/top/ids_top.v"
# Everything synthesis reads: the RTL, the flow settings and constraints,
# and the register map header the RTL includes
design_paths="rtl syn include"
list=()
revisions=()

record() {
  local name="$1" dir="$2" netlist="$3" result revision
  result=$(cat "$dir/status" 2>/dev/null || echo not-run)
  revision=$(cat "$dir/revision" 2>/dev/null || echo unknown)
  revisions+=("$(printf '%-12s %-16s %-12s %s' "$name" "$revision" "$result" "$netlist")")
  if [ "$result" != ok ] || [ ! -s "$netlist" ] || [ "$revision" = unknown ]; then
    echo "gls: $name has no usable netlist (status $result, revision $revision, $netlist)"
    status=1
    return
  fi
  # Stale: synthesized from a tree with uncommitted changes, whose sources
  # cannot be known, or from a revision whose design sources differ from
  # those of this tree (committed or not)
  if [[ "$revision" == *-dirty ]]; then
    echo "gls: $name netlist is stale: synthesized from revision $revision," \
      "with uncommitted changes (make synth BUILDS=large SYN_UNITS=${name#ids_})"
    status=1
    return
  fi
  if ! git cat-file -e "$revision^{commit}" 2>/dev/null; then
    echo "gls: $name netlist is stale: revision $revision is not in this repository"
    status=1
    return
  fi
  if ! git diff --quiet "$revision" -- $design_paths \
    || [ -n "$(git ls-files --others --exclude-standard -- $design_paths)" ]; then
    echo "gls: $name netlist is stale: the design sources changed since revision $revision" \
      "(make synth BUILDS=large SYN_UNITS=${name#ids_})"
    status=1
    return
  fi
  list+=("$(realpath "$netlist")")
}

# Top-level glue and its unit list, or the units named after the folders
shift 2
if [ $# -gt 0 ]; then
  for unit in "$@"; do
    dir="$syn_dir/$unit"
    record "ids_$unit" "$dir" "$dir/results/asap7/ids_$unit/base/1_2_yosys.v"
  done
else
  if [ ! -s "$top" ] || [ ! -s "$top.units" ]; then
    echo "gls: $top or its unit list is missing (make synth BUILDS=large)"
    exit 1
  fi
  record ids_top "$syn_dir/top" "$top"
  for unit in $(cat "$top.units"); do
    dir="$syn_dir/${unit#ids_}"
    record "$unit" "$dir" "$dir/results/asap7/$unit/base/1_2_yosys.v"
  done
fi

# Revision table, kept beside the results
{
  printf '%-12s %-16s %-12s %s\n' netlist revision status file
  printf '%s\n' "${revisions[@]}"
  echo "source revision of this run: $(git describe --always --dirty)"
} > "$out_dir/revisions.txt"
cat "$out_dir/revisions.txt"
[ $status = 0 ] || exit 1

# The list changes only with the netlists, so builds stay up to date
printf '%s\n' "${list[@]}" > "$out_dir/netlists.f.new"
if cmp -s "$out_dir/netlists.f.new" "$out_dir/netlists.f"; then
  rm "$out_dir/netlists.f.new"
else
  mv "$out_dir/netlists.f.new" "$out_dir/netlists.f"
fi
