#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proof of a surviving mutant
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."

TABLE=dv/mutants/mutants.tsv
OUT=$(realpath -m "${BUILD:-build}")/mutants
JOBS=${JOBS:-2}

# Both sides read the unit's file list, the package and the interfaces; the
# gate side reads the mutated copy of the row's file instead of the original.
prove_one() {
  local id=$1 unit file line class operator old new test waiver
  IFS=$'\t' read -r id unit file line class operator old new test waiver \
    < <(awk -F'\t' -v id="$1" '$1 == id' "$TABLE")
  [[ -n ${id:-} ]] || { echo "$1: not in the table"; return 1; }

  local dir=$OUT/proof-$id
  rm -rf "$dir"
  mkdir -p "$dir"
  perl -e '
    my ($file, $line, $old, $new) = @ARGV;
    open my $in, "<", $file or exit 3;
    my @lines = <$in>;
    my $squash = sub { (my $t = shift) =~ s/\s+/ /g; $t =~ s/^ | $//g; $t };
    my @hits = grep { $squash->($lines[$_]) eq $squash->($old) } 0 .. $#lines;
    exit 3 unless @hits;
    my ($at) = sort { abs($a + 1 - $line) <=> abs($b + 1 - $line) } @hits;
    my ($indent) = $lines[$at] =~ /^(\s*)/;
    $lines[$at] = "$indent$new\n";
    print @lines;
  ' "$file" "$line" "$old" "$new" > "$dir/gate.sv" || { echo "$id: line gone"; return 1; }

  if [[ $waiver == *equiv_make* ]]; then
    prove_unit "$id" "$unit" "$file" "$old" "$dir"
    return
  fi

  # The variables of the always_comb block around the mutated line may
  # differ, as they are cut points only; equivalence is checked at every
  # other matched net, outputs and registers included.
  local top common gold gate free
  free=$(perl -e '
    my ($file, $at) = @ARGV;
    open my $in, "<", $file or exit 3;
    my @lines = <$in>;
    my $start = $at - 1;
    $start-- while $start > 0 && $lines[$start] !~ /^\s*(always_comb|always_ff|assign)\b/;
    exit 0 unless $lines[$start] =~ /^(\s*)always_comb\b/;
    my $indent = $1;
    my %seen;
    for my $i ($start + 1 .. $#lines) {
      last if $lines[$i] =~ /^${indent}end\b/;
      $seen{$1} = 1 if $lines[$i] =~ /^\s*([A-Za-z_]\w*)\s*(\[[^=]*\])?\s*=[^=]/;
    }
    print join(" ", sort keys %seen);
  ' "$file" "$line")
  [[ -n $free ]] || free=$(sed -n 's/^[[:space:]]*\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' <<< "$old")
  top=$(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' "$file" | head -n 1)
  common="$PWD/rtl/ids_pkg.sv $(ls "$PWD"/rtl/if/*.sv | tr '\n' ' ')"
  gold=$(sed "s#^#$PWD/#" "rtl/$unit/$unit.f" | tr '\n' ' ')
  gate=${gold//$PWD\/$file/$dir/gate.sv}
  cat > "$dir/$id.eqy" <<CONF
[gold]
read_slang --allow-toplevel-iface-ports --top $top $common $gold
prep -top $top

[gate]
read_slang --allow-toplevel-iface-ports --top $top $common $gate
prep -top $top

[match *]
$(for net in $free; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$net" "$net"; done)

[strategy sat]
use sat
depth 5
CONF
  (cd "$dir" && TMPDIR=/tmp eqy -j "$JOBS" -f "$id.eqy" > eqy.log 2>&1)
  if grep -q "DONE (PASS" "$dir/eqy.log"; then
    echo "$id: equivalent"
  else
    echo "$id: not proved, see $dir/eqy.log"
    return 1
  fi
}

# A mutant whose waiver names equiv_make is compared at the unit's ports,
# for a mutated register whose own module's outputs differ. Both copies of
# the unit are flattened, every net is matched by name except the mutated
# variable and its aliases, and equiv_simple and equiv_induct must prove
# every matched net equal. The eqy sat strategy is not used for these,
# because it passed a changed reset value on an output of ids_bsr_exp.
prove_unit() {
  local id=$1 unit=$2 file=$3 old=$4 dir=$5
  local top module var inst common gold gate
  top=ids_$unit
  module=$(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' "$file" | head -n 1)
  var=$(sed -n 's/^[[:space:]]*\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' <<< "$old")
  common="$PWD/rtl/ids_pkg.sv $PWD/rtl/common/ids_fifo.sv $PWD/rtl/common/ids_ram_1r1w.sv"
  common+=" $(ls "$PWD"/rtl/common/ids_line_store.sv "$PWD"/rtl/common/ids_ram_1rw.sv "$PWD"/rtl/if/*.sv | tr '\n' ' ')"
  gold=$(sed "s#^#$PWD/#" "rtl/$unit/$unit.f" | tr '\n' ' ')
  gate=${gold//$PWD\/$file/$dir/gate.sv}

  # Names of the mutated register in the flattened unit
  local sel=""
  if [[ $module == "$top" ]]; then
    sel="w:$var"
  else
    for inst in $(cat rtl/$unit/*.sv | tr '\n' ' ' |
      grep -oP "\b$module\s*(#\s*\(.*?\)\s*)?\K\w+(?=\s*\()"); do
      sel+=" w:$inst.$var"
    done
  fi
  [[ -n $sel ]] || { echo "$id: no instance of $module in $top"; return 1; }

  (cd "$dir" && TMPDIR=/tmp yosys -q -p "
      read_slang --allow-toplevel-iface-ports --top $top $common $gold
      prep -flatten -top $top
      tee -q -o $dir/aliases.txt select -list $sel %a" > aliases.log 2>&1) ||
    { echo "$id: not proved, see $dir/aliases.log"; return 1; }
  sed 's#^[^/]*/##' "$dir/aliases.txt" > "$dir/blacklist.txt"
  [[ -s $dir/blacklist.txt ]] || { echo "$id: $var not found in $top"; return 1; }

  cat > "$dir/$id.ys" <<CONF
read_slang --allow-toplevel-iface-ports --top $top $common $gold
prep -flatten -top $top
rename $top gold
design -stash gold
read_slang --allow-toplevel-iface-ports --top $top $common $gate
prep -flatten -top $top
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
async2sync
equiv_make -blacklist $dir/blacklist.txt gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 2
equiv_induct -seq 1
equiv_status -assert
CONF
  (cd "$dir" && TMPDIR=/tmp yosys -l equiv.log -q "$id.ys" > /dev/null 2>&1)
  if grep -q "Of those cells [0-9]* are proven and 0 are unproven" "$dir/equiv.log"; then
    echo "$id: equivalent at the ports of $top ($(tr '\n' ' ' < "$dir/blacklist.txt")left unmatched)"
  else
    echo "$id: not proved, see $dir/equiv.log"
    return 1
  fi
}

status=0
for id in "$@"; do prove_one "$id" || status=1; done
exit $status
