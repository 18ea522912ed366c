#!/bin/bash
# ============================================================================
# summary.sh : unit table and worst paths of a make synth run
# ============================================================================

status=0

figure() {
  awk -v key="$1" '$1 == key { print $2 }' "$2"
}

row() {
  printf "%-9s %-12s %8s %7s %10s %6s %10s %8s %10s %5s\n" "$@"
}

worst_paths() {
  awk -v unit="$1" '
    NF >= 5 && $NF ~ /^-?[0-9.]+$/ {
      # Register names lose the cell suffix that yosys appends
      start = $1; end = $3
      sub(/\$_[A-Z0-9_]+_\/[A-Z]+$/, "", start)
      sub(/\$_[A-Z0-9_]+_\/[A-Z]+$/, "", end)
      print $NF, unit, start, end
    }' "$2"
}

for build in $BUILDS; do

  # Unit table
  echo
  echo "$build build, slow corner, 3.0 ns"
  row unit status cells flops "cell um2" macros "macro um2" "wns ps" "tns ps" fails
  for unit in $UNITS top; do
    dir=$SYN_DIR/$build/$unit
    fig=$dir/figures.txt
    result=$(cat "$dir/status" 2>/dev/null || echo not-run)
    [ "$result" = ok ] && [ ! -s "$fig" ] && result=no-figures
    if [ "$result" = ok ] && [ "$(figure blackboxes "$fig")" != 0 ]; then
      result=incomplete
    fi
    case $result in
      ok | incomplete)
        fails=$(figure violations "$fig")
        [ "$fails" -gt 0 ] && status=1
        [ "$unit" = top ] && echo
        row "$unit" "$result" "$(figure cells "$fig")" "$(figure flops "$fig")" \
          "$(figure cell_area "$fig")" "$(figure macros "$fig")" \
          "$(figure macro_area "$fig")" "$(figure wns "$fig")" \
          "$(figure tns "$fig")" "$fails"
        ;;
      *)
        row "$unit" "$result" "see $dir"
        ;;
    esac
    if [ "$result" != ok ]; then
      status=1
    fi
    if [ "$result" = incomplete ]; then
      echo "top blackboxes, no netlist: $(awk '$1 == "blackboxes" { print $3 }' "$fig")"
    fi
  done

  # Macros by type
  echo
  echo "$build build, macros"
  for unit in $UNITS; do
    list=$SYN_DIR/$build/$unit/macros.txt
    [ -f "$list" ] && awk -v unit="$unit" '{ printf "%-9s %-20s %4d\n", unit, $1, $2 }' "$list"
  done

  # Worst paths
  echo
  echo "$build build, 20 worst setup paths of the unit runs"
  for unit in $UNITS; do
    paths=$SYN_DIR/$build/$unit/paths.txt
    [ -f "$paths" ] && worst_paths "$unit" "$paths"
  done | sort -g | head -20 |
    awk '{ printf "%9.1f  %-8s %-40s -> %s\n", $1, $2, $3, $4 }'
  echo
  echo "$build build, 20 worst setup paths of ids_top"
  paths=$SYN_DIR/$build/top/paths.txt
  [ -f "$paths" ] && worst_paths top "$paths" | sort -g | head -20 |
    awk '{ printf "%9.1f  %-44s -> %s\n", $1, $3, $4 }'
done

exit $status
