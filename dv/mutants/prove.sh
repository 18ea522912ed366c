#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proof of a surviving mutant with eqy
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

status=0
for id in "$@"; do prove_one "$id" || status=1; done
exit $status
