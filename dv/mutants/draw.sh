#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw the mutant lines and pick their faults
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."
export LC_ALL=C

TABLE=dv/mutants/mutants.tsv
UNITS="cmd bsr cavlc cabac mbp itq ref mci ipr dbf axi"
SEED=ids-mutants-1
PER_CLASS=15
FILES=""

# A later draw names its own seed and only appends rows
case ${1:-} in
  --pool) ;;
  --add)
    # Optional RTL files after the count limit the draw to those files
    SEED=$2
    PER_CLASS=$3
    shift 3
    FILES="$*"
    ;;
  *)
    if [[ -e $TABLE ]]; then
      echo "$TABLE exists, a later draw is: $0 --add SEED PER_CLASS [FILE...]" >&2
      exit 1
    fi
    ;;
esac

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
# Prints unit, file, line, class, operator, old text, new text. The first
# operator of the fixed order that applies to the line's expression is taken.
candidates() {
  perl -e '
    my ($unit, $file) = @ARGV;
    my $ctl = qr/state|valid|ready|fire|busy|done|start|_en\b|^en_|enable|count|cnt|last|stall|req|ack|full|empty|pop|push|credit|pend|open|close|idle|hold|err|avail|phase|ptr|used|grant|first|active|flush|release|commit|discard|issue|accept|wait|fail|reject|error|lock|match|hit|miss|sel\b/;
    my @ops = (
      [eq    => sub { $_[0] =~ s/(==|!=)/$1 eq "==" ? "!=" : "=="/e }],
      [rel   => sub { $_[0] =~ s/(?<![<>=!-])([<>])(=?)(?![<>])/$1 . ($2 ? "" : "=")/e }],
      [arith => sub { $_[0] =~ s/(?<=\s)([+-])(?=\s)/$1 eq "+" ? "-" : "+"/e }],
      [bit   => sub { $_[0] =~ s/(?<=\s)([&|])(?=\s)/$1 eq "&" ? "|" : "&"/e }],
      [logic => sub { $_[0] =~ s/(?<=\s)(&&|\|\|)(?=\s)/$1 eq "&&" ? "||" : "&&"/e }],
      [invert => \&invert],
      [const => sub { $_[0] =~ s/(?<![\d\x27])1\x27b([01])/"1\x27b" . (1 - $1)/e }],
      [off_by_one => \&off_by_one],
      [drop_term => sub { $_[0] =~ s/\s(\^|\*|<<<?|>>>?)\s[\w.\x27]+(\[[^\]]*\])*(?=[\s;)])// }],
    );
    my $if_line = 0;

    sub balanced { my $t = shift; my $d = 0;
      for (split //, $t) { $d++ if $_ eq "("; $d-- if $_ eq ")"; return 0 if $d < 0 }
      return $d == 0 }
    sub invert {
      return 1 if $_[0] =~ s/^!\s*(?=[\w.\[\]]+$|\(.*\)$)//;
      return $_[0] = "!($_[0])" if $if_line;
      return 0 unless $_[0] =~ /^(.*?)\s\?\s/ && balanced($1);
      return $_[0] =~ s/^(.*?)\s\?\s/!($1) ? /;
    }
    sub off_by_one {
      if ($_[0] =~ /(\d+)\x27d(\d+)/) {
        my ($w, $v) = ($1, $2); my $n = $v + 1 < 2**$w ? $v + 1 : $v - 1;
        return $_[0] =~ s/\d+\x27d\d+/$w\x27d$n/;
      }
      while ($_[0] =~ /(?<![\w\x27.])(\d+)(?![\w\x27{])/g) {
        my ($pos, $v) = ($-[1], $1); my $pre = substr($_[0], 0, $pos);
        next if ($pre =~ tr/[//) != ($pre =~ tr/]//);
        substr($_[0], $pos, length $v) = $v + 1; return 1;
      }
      return 0;
    }

    open my $fh, "<", $file or die;
    my ($in_comment, $cont_class) = (0, "");
    while (my $line = <$fh>) {
      chomp $line;
      my $code = $line;
      if ($in_comment) { next unless $code =~ s/^.*?\*\///; $in_comment = 0 }
      $code =~ s/\/\*.*?\*\///g;
      if ($code =~ s/\/\*.*$//) { $in_comment = 1 }
      $code =~ s/\s*\/\/.*$//;
      next if $code =~ /^\s*$/;

      # Expression region and class
      my ($start, $len, $class) = (-1, 0, "");
      $if_line = 0;
      if ($code =~ /^\s*(?:[\w\x27,\s]+:\s*)?(?:end\s+)?(?:else\s+)?if\s*\(/) {
        my ($open, $d) = ($+[0] - 1, 0);
        for my $i ($open .. length($code) - 1) {
          my $c = substr($code, $i, 1); $d++ if $c eq "("; $d-- if $c eq ")";
          if ($d == 0) { ($start, $len) = ($open + 1, $i - $open - 1); last }
        }
        ($class, $if_line) = ("control", 1);
      } elsif ($code =~ /^(\s*(?:assign\s+)?(?:[\w\x27,\s]+:\s+)?(\{[^}]*\}|[\w.]+(?:\[[^\]]*\])*(?:\.\w+(?:\[[^\]]*\])*)*)\s*(?:<=|=)\s)(.*?)\s*;?\s*$/
               || $code =~ /^(\s*(?:[\w\x27,\s]+:\s+)?(return)\s+)(.*?)\s*;\s*$/) {
        ($start, $len) = ($-[3], $+[3] - $-[3]);
        $class = ($2 =~ $ctl) ? "control" : "data";
        $cont_class = ($code =~ /;\s*$/) ? "" : $class;
      } elsif ($cont_class ne "") {
        $code =~ /^\s*(.*?)\s*;?\s*$/;
        ($start, $len, $class) = ($-[1], $+[1] - $-[1], $cont_class);
        $cont_class = "" if $code =~ /;\s*$/;
      }
      next if $start < 0 || $len <= 0;

      # Skip resets and constant table rows
      my $region = substr($code, $start, $len);
      next if $region =~ /rst_n/;
      (my $names = $region) =~ s/\d*\x27[sS]?[dhbo][\w]+|\x27[01]//g;
      next if $code =~ /^\s*[\w\x27,\s]+:/ && $names !~ /[A-Za-z_]/;

      for my $op (@ops) {
        my $new = $region;
        next unless $op->[1]->($new) && $new ne $region;
        my $mutant = $line;
        substr($mutant, $start, $len) = $new;
        s/^\s+|\s+$//g for (my $old = $line), $mutant;
        print join("\t", $unit, $file, $., $class, $op->[0], $old, $mutant), "\n";
        last;
      }
    }' "$@"
}

test_of() {
  case $1:$(basename "$2") in
    cmd:*)                    echo test-unit-cmd ;;
    bsr:*)                    echo test-bsr ;;
    cavlc:*)                  echo test-cavlc ;;
    cabac:ids_cabac_engine*)  echo test-cabac-engine ;;
    mbp:*)                    echo test-mbp ;;
    itq:*)                    echo test-itq ;;
    ref:*)                    echo test-ref-large test-ref-small ;;
    mci:*)                    echo test-mci-large test-mci-small ;;
    ipr:*)                    echo test-ipr ;;
    dbf:*)                    echo test-dbf ;;
    axi:*)                    echo test-unit-axi ;;
    *)                        echo test-top ;;
  esac
}

random_stream() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass "pass:$1" </dev/zero 2>/dev/null
}

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
pool=$(mktemp)
trap 'rm -f "$pool"' EXIT
for unit in $UNITS; do
  for file in rtl/$unit/*.sv; do
    case $file in *_pkg.sv | *_rom.sv) continue ;; esac
    [[ -z $FILES || " $FILES " == *" $file "* ]] || continue
    candidates "$unit" "$file"
  done
done >"$pool"

if [[ ${1:-} == --pool ]]; then
  cat "$pool"
  exit 0
fi

# Lines already in the table are not drawn again
if [[ -e $TABLE ]]; then
  awk -F'\t' 'NR == FNR { if ($1 ~ /^M/) seen[$3 FS $7] = 1; next }
              !(($2 FS $6) in seen)' "$TABLE" "$pool" >"$pool.new"
  mv "$pool.new" "$pool"
  next_id=$(awk -F'\t' '$1 ~ /^M/ { n = substr($1, 2) + 0 } END { print n + 1 }' "$TABLE")
else
  next_id=1
  {
    echo "# Deliberate test bugs. Each row is applied to a copy of the RTL to check that its test fails; none is ever part of the product."
    printf '%s\t' id unit file line class operator old new test
    echo waiver
  } >"$TABLE"
fi

# Shuffle each class, then take one line per unit in turn so the draw is spread
for class in control data; do
  awk -F'\t' -v c=$class '$4 == c' "$pool" \
    | shuf --random-source=<(random_stream "$SEED-$class") \
    | awk -F'\t' '{ print ++rank[$1] "\t" NR "\t" $0 }' \
    | sort -t$'\t' -k1,1n -k2,2n | cut -f3- | awk -v n="$PER_CLASS" 'NR <= n'
done | while IFS=$'\t' read -r unit file line class operator old new; do
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$next_id" "$unit" "$file" "$line" \
    "$class" "$operator" "$old" "$new" "$(test_of "$unit" "$file")"
  next_id=$((next_id + 1))
done >>"$TABLE"

echo "$(grep -c '^M' "$TABLE") rows in $TABLE"
