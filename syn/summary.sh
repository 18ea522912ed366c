#!/bin/bash
# ============================================================================
# summary.sh : unit table and worst paths of a make synth run
# ============================================================================

status=0
figure_keys="cells flops cell_area macros macro_area wns tns violations"

figure() {
  awk -v key="$1" '$1 == key { print $2 }' "$2"
}

numeric() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

row() {
  printf "%-9s %-12s %-10s %8s %7s %10s %6s %10s %8s %10s %5s\n" "$@"
}

# Paths of one run as "slack start end", worst first. A line that is neither
# the header nor a path makes the call fail.
paths() {
  awk '
    NR <= 2 || NF == 0 { next }
    NF == 5 && $5 ~ /^-?[0-9]+(\.[0-9]+)?$/ {
      # Register names lose the cell suffix that yosys appends
      start = $1; end = $3
      sub(/\$_[A-Z0-9_]+_\/[A-Z]+$/, "", start)
      sub(/\$_[A-Z0-9_]+_\/[A-Z]+$/, "", end)
      print $5, start, end
      next
    }
    { bad = 1 }
    END { exit bad }' "$1" | sort -g
  return "${PIPESTATUS[0]}"
}

for build in $BUILDS; do

  # Unit table
  echo
  echo "$build build, slow corner, 3.0 ns"
  row unit status revision cells flops "cell um2" macros "macro um2" "wns ps" "tns ps" fails
  for unit in $UNITS top; do
    dir=$SYN_DIR/$build/$unit
    fig=$dir/figures.txt
    result=$(cat "$dir/status" 2>/dev/null || echo not-run)
    revision=$(cat "$dir/revision" 2>/dev/null || echo unknown)
    if [ "$result" = ok ]; then
      for key in $figure_keys; do
        numeric "$(figure "$key" "$fig" 2>/dev/null)" || result=no-figures
      done
    fi
    if [ "$result" = ok ] && [ "$(figure blackboxes "$fig")" != 0 ]; then
      result=incomplete
    fi
    [ "$unit" = top ] && echo
    case $result in
      ok | incomplete)
        fails=$(figure violations "$fig")
        [ "$fails" -gt 0 ] && status=1
        row "$unit" "$result" "$revision" "$(figure cells "$fig")" "$(figure flops "$fig")" \
          "$(figure cell_area "$fig")" "$(figure macros "$fig")" \
          "$(figure macro_area "$fig")" "$(figure wns "$fig")" \
          "$(figure tns "$fig")" "$fails"
        ;;
      *)
        printf "%-9s %-12s %-10s see %s\n" "$unit" "$result" "$revision" "$dir"
        ;;
    esac
    [ "$result" != ok ] && status=1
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
  echo "$build build, worst setup paths per unit (ps)"
  for unit in $UNITS top; do
    count=3
    [ "$unit" = top ] && count=20
    file=$SYN_DIR/$build/$unit/paths.txt
    if [ ! -f "$file" ]; then
      echo "$unit: no paths"
      status=1
      continue
    fi
    list=$(paths "$file") || {
      echo "$unit: unparsed lines in $file"
      status=1
    }
    echo "$list" | head -$count |
      awk -v unit="$unit" 'NF == 3 { printf "%-9s %9.1f  %-44s -> %s\n", unit, $1, $2, $3 }'
  done
done

exit $status
