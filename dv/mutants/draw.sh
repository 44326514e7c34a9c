#!/usr/bin/env bash
# Mutant draw
set -euo pipefail

cd "$(dirname "$0")/../.."

TABLE=dv/mutants/table.tsv
SEED=$(cat dv/mutants/seed)
TOTAL=30

die() {
  echo "draw: ERROR: $*" >&2
  exit 1
}

# Candidate faults as file, line, class, operator, old text and new text
read -r -d '' SCANNER << 'PERL' || true
use strict;
use warnings;

my $control = qr/state|valid|ready|count|_en\b|enable|start|done|last|first|busy|full|empty|ptr|pending|stall|idle|flush|hold|pop|push|drop|commit|apply|error|err\b|pass|fail|miss|loss|lock|wrap|head|bank|iter|seq|phase|half|window|index|grant|req|limit|match|_met\b|inflight/;
my $enable = qr/(?:_valid|_ready|_en|_enable|_we|_start|_load|_done|_push|_pop|_clear)(?:_s\d+)?$/;

for my $file (@ARGV) {
  open(my $in, '<', $file) or die "cannot read $file\n";
  my ($header, $reset, $target) = (0, 0, '');
  while (my $line = <$in>) {
    chomp $line;
    my $number = $.;
    (my $code = $line) =~ s/\/\/.*$//;

    # Skip the port list, reset arms, declarations and bare keywords
    $header = 1 if $code =~ /^\s*module\b/;
    if ($header) {
      $header = 0 if $code =~ /^\s*\)\s*;/;
      next;
    }
    if ($reset && $code =~ /^\s*end\b/) {
      $reset--;
    } elsif ($reset) {
      $reset += () = $code =~ /\bbegin\b/g;
      $reset -= () = $code =~ /\bend\b/g;
    }
    my $in_reset = $reset > 0;
    if ($code =~ /^\s*if\s*\(\s*[!~]\s*rst_n\s*\)\s*begin/) {
      $reset = 1;
      next;
    }
    next if $code =~ /^\s*(?:input|output|inout|wire|reg|integer|genvar|localparam|parameter|endmodule|function|endfunction|generate|endgenerate|always|for|case|casez|`|\/\*|\*)/;
    next if $code =~ /^\s*\.\w+\(\s*[\w\[\]:+\-*]*\s*\),?\s*$/;
    next if $code !~ /[a-z]/ || $code =~ /^\s*(?:end|else|begin|endcase)\b[\s\w:]*$/;

    # Find the expression and the class of the line
    my ($start, $condition, $label) = (0, 0, 0);
    if ($code =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*\()/) {
      $start = length $1;
      $condition = 1;
    } elsif ($code =~ /^(\s*[\w']+(?:\s*,\s*[\w']+)*\s*:(?!:))/ && $code !~ /\?/) {
      $start = length $1;
      $label = 1;
    }
    if ($code =~ /^(\s*(?:assign\s+)?(?:[\w']+(?:\s*,\s*[\w']+)*\s*:\s*)?(\w+)(?:\[[^\]]*\])?\s*(?:<=|=)(?!=))/ && !$condition) {
      $start = length $1;
      $target = $2;
    }
    my $compare = substr($code, $start) =~ /==|!=|[^<>=]<[^<]|[^<>]>[^>]/ ? 1 : 0;
    my $counter = $target ne '' && $code =~ /\b\Q$target\E\s*[-+]/;
    my $class = ($condition || $label || $compare || $counter || $target =~ $control) ? 'control' : 'data';
    next if $in_reset && $class eq 'data';

    # Operators found outside selects
    my @faults;
    my $depth = 0;
    my $after_operand = 0;
    my $last = '';
    my $text = $code;
    for (my $i = $start; $i < length $text; $i++) {
      my $rest = substr($text, $i);
      my $char = substr($text, $i, 1);
      if ($char eq '[') { $depth++; next; }
      if ($char eq ']') { $depth--; $after_operand = 1; next; }
      next if $char =~ /\s/;
      if ($depth > 0) { next; }
      my $between_constants = $last =~ /^[A-Z0-9_']+$/ && $rest =~ /^\S+\s*[A-Z0-9_']+\b(?!\s*\[)/;
      my $swap = sub {
        push @faults, [$_[0], substr($line, 0, $i) . $_[2] . substr($line, $i + $_[1])]
          unless $between_constants && $_[0] ne 'const-inc';
      };
      if ($rest =~ /^(\d+)'([sS]?)([bdhBDH])([0-9a-fA-F_]+)/) {
        my ($width, $signed, $base, $digits) = ($1, $2, lc $3, $4);
        my $literal = length $&;
        $last = $&;
        (my $clean = $digits) =~ s/_//g;
        my $value = $base eq 'b' ? oct("0b$clean") : $base eq 'h' ? hex($clean) : $clean;
        $value = ($value + 1) % (2**$width) if $width < 48;
        my $new = $base eq 'b' ? sprintf('%0*b', length $clean, $value) : $base eq 'h' ? sprintf('%0*x', length $clean, $value) : $value;
        $swap->('const-inc', $literal, "$width'$signed$3$new") if $width < 48;
        $i += $literal - 1;
        $after_operand = 1;
      } elsif ($rest =~ /^\d+/) {
        $last = $&;
        $swap->('const-inc', length $&, $& + 1);
        $i += length($&) - 1;
        $after_operand = 1;
      } elsif ($rest =~ /^[A-Za-z_][\w\$]*/) {
        $last = $&;
        $i += length($&) - 1;
        $after_operand = 1;
      } elsif ($rest =~ /^(===|!==|<<|>>|\+:|-:)/) {
        $i += length($&) - 1;
        $after_operand = 0;
      } elsif ($rest =~ /^(==|!=)/) {
        $swap->('eq-ne', 2, $1 eq '==' ? '!=' : '==');
        $i++;
        $after_operand = 0;
      } elsif ($rest =~ /^([<>]=?)/) {
        my %other = ('<' => '<=', '<=' => '<', '>' => '>=', '>=' => '>');
        $swap->('lt-le', length $1, $other{$1});
        $i += length($1) - 1;
        $after_operand = 0;
      } elsif ($rest =~ /^(&&|\|\||[&|])/ && $after_operand) {
        my %other = ('&&' => '||', '||' => '&&', '&' => '|', '|' => '&');
        $swap->('and-or', length $1, $other{$1});
        $i += length($1) - 1;
        $after_operand = 0;
      } elsif ($rest =~ /^(~\^|\^)/ && $after_operand) {
        $swap->('xor-xnor', length $1, $1 eq '^' ? '~^' : '^');
        $i += length($1) - 1;
        $after_operand = 0;
      } elsif ($rest =~ /^[+-]/ && $after_operand) {
        $swap->('add-sub', 1, $char eq '+' ? '-' : '+');
        $after_operand = 0;
      } elsif ($rest =~ /^[!~](?![=^])/ && !$after_operand) {
        $swap->('drop-not', 1, '');
        $after_operand = 0;
      } else {
        $after_operand = $char =~ /[)}]/ ? 1 : 0;
      }
    }

    # Whole-line faults: an inverted condition, swapped arms, a held enable
    if ($line =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$/) {
      my ($head, $test, $tail) = ($1, $2, $3 // '');
      push @faults, ['invert-if', "$head(!($test))$tail"];
      if ($test =~ /^\w+$/ && $test =~ $enable) {
        push @faults, ['stuck-0', "$head(1'b0)$tail"], ['stuck-1', "$head(1'b1)$tail"];
      }
    }
    if ($line =~ /^(.*?[^=!<>]=\s*)([^?;]+?)\s*\?\s*([^:;]+?)\s*:\s*([^:;]+?)(;\s*)$/ && $3 ne $4) {
      push @faults, ['swap-mux', "$1$2 ? $4 : $3$5"];
    }
    if ($line =~ /^(\s*(?:assign\s+)?)(\w+)(\s*<?=\s*)(.+);\s*$/) {
      my ($head, $name, $arrow, $value) = ($1, $2, $3, $4);
      if ($name =~ $enable && $value !~ /^[\d']/) {
        push @faults, ['stuck-0', "$head$name${arrow}1'b0;"], ['stuck-1', "$head$name${arrow}1'b1;"];
      }
    }

    my %seen;
    for my $fault (@faults) {
      next if $fault->[1] eq $line || $seen{$fault->[1]}++;
      print join("\t", $file, $number, $class, $fault->[0], $line, $fault->[1]), "\n";
    }
    $target = '' if $code =~ /;\s*$/;
  }
}
PERL

# Byte stream for shuf, fixed by the seed and a key
stream() {
  local counter
  for counter in $(seq 0 63); do
    printf '%s:%s:%d' "$SEED" "$1" "$counter" | sha256sum | cut -c1-64
  done | perl -ne 'chomp; print pack("H*", $_)'
}

# Unit test of each file
test_for() {
  case "$1" in
    rtl/siso/*radix4*) echo unit-siso-r4 ;;
    rtl/bm/*radix4*) echo test-bm-r4 ;;
    rtl/pi/ftd_pi_xbank.v | rtl/pi/ftd_pi_xqueue.v) echo test-pi-xbank ;;
    rtl/llr/*) echo unit-llr ;;
    rtl/siso/*) echo unit-siso ;;
    rtl/pi/*) echo test-pi ;;
    rtl/bm/*) echo test-bm ;;
    rtl/engine/* | rtl/ctl/ftd_ctl_seq.v) echo test-engine ;;
    rtl/ring/* | rtl/ctl/ftd_ctl_sched.v) echo test-ring-large,test-ring-small ;;
    rtl/in/*) echo unit-in,unit-sync,unit-sync-slots ;;
    rtl/sync/*) echo unit-sync,unit-sync-slots ;;
    rtl/out/*) echo test-out-large,test-out-small ;;
    rtl/csr/*) echo test-csr-large,test-csr-small ;;
    *) die "no unit test is known for $1" ;;
  esac
}

rows() {
  grep -v '^#' "$TABLE" | tail -n +2
}

units() {
  find rtl -mindepth 1 -maxdepth 1 -type d | sed 's|^rtl/||' | grep -vxE 'common|include|sva|top' | LC_ALL=C sort
}

scan_unit() {
  perl -e "$SCANNER" $(find "rtl/$1" -maxdepth 1 -name "${FILES:-*.v}" | LC_ALL=C sort)
}

# Draw lines of one unit and class and append a row for each
draw() {
  local unit=$1 class=$2 count=$3 round=$4 status=$5
  local work file line old choices operator picked number
  work=$(mktemp -d)
  scan_unit "$unit" > "$work/faults"

  # Take lines of the class whose text is not in the table yet
  rows | cut -f3,5 > "$work/taken"
  # The text pattern is read from the environment, where awk keeps its backslashes
  TEXT=${TEXT:-} awk -F'\t' -v class="$class" 'FILENAME == ARGV[1] { taken[$0] = 1; next }
    $3 == class && !(($1 "\t" $5) in taken) && (ENVIRON["TEXT"] == "" || $5 ~ ENVIRON["TEXT"]) { print $1 "\t" $2 }' \
    "$work/taken" "$work/faults" |
    LC_ALL=C sort -u -t$'\t' -k1,1 -k2,2n > "$work/lines"
  [ "$(wc -l < "$work/lines")" -ge "$count" ] || die "$unit has too few $class lines"
  shuf -n "$count" --random-source=<(stream "$unit:$class:$round") "$work/lines" |
    LC_ALL=C sort -t$'\t' -k1,1 -k2,2n > "$work/picked"

  # Pick an operator, then one of its places on the line
  while IFS=$'\t' read -r file line; do
    choices=$(awk -F'\t' -v f="$file" -v l="$line" '$1 == f && $2 == l' "$work/faults")
    old=$(head -1 <<< "$choices" | cut -f5)
    operator=$(cut -f4 <<< "$choices" | sort -u | shuf -n 1 --random-source=<(stream "operator:$file:$line:$old"))
    picked=$(awk -F'\t' -v o="$operator" '$4 == o' <<< "$choices" | shuf -n 1 --random-source=<(stream "$file:$line:$old"))
    number=$( { rows | cut -f1; grep -o '^# removed M[0-9]*' "$TABLE" | cut -d' ' -f3 || true; } |
      sed 's/^M0*//' | sort -n | tail -1)
    printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$((${number:-0} + 1))" "$unit" "$file" "$line" \
      "$old" "$(cut -f6 <<< "$picked")" "$class" "$operator" "$(test_for "$file")" "$status" "$round" >> "$TABLE"
    echo "draw: $(tail -1 "$TABLE" | cut -f1) $file:$line $class $operator"
  done < "$work/picked"
  rm -rf "$work"
}

case "$#" in
  # First draw: share the rows by candidate lines, half of them control lines
  0)
    [ -z "$(rows)" ] || die "$TABLE already has rows, so draw one unit at a time"
    for unit in $(units); do
      printf '%s\t%s\n' "$unit" "$(scan_unit "$unit" | cut -f1,2 | sort -u | wc -l)"
    done | awk -F'\t' -v total="$TOTAL" '
      { unit[NR] = $1; share[NR] = total * $2; sum += $2 }
      END {
        for (i = 1; i <= NR; i++) { whole[i] = int(share[i] / sum); rest[i] = share[i] / sum - whole[i]; given += whole[i] }
        for (; given < total; given++) {
          best = 1
          for (i = 2; i <= NR; i++) if (rest[i] > rest[best]) best = i
          whole[best]++; rest[best] = -1
        }
        for (i = 1; i <= NR; i++) {
          control = int(whole[i] / 2) + (whole[i] % 2 && odd % 2 == 0)
          odd += whole[i] % 2
          print unit[i], control, whole[i] - control
        }
      }' | while read -r unit control data; do
      echo "draw: $unit, $control control and $data data lines"
      [ "$control" -eq 0 ] || draw "$unit" control "$control" 1 pending
      [ "$data" -eq 0 ] || draw "$unit" data "$data" 1 pending
    done
    ;;

  # Later draw: rows for one unit, or for its files that match a name pattern,
  # or for the lines of those files whose text matches a pattern
  3 | 4 | 5)
    FILES=${4:-}
    TEXT=${5:-}
    [ -d "rtl/$1" ] || die "no unit $1 under rtl/"
    case "$2" in control | data) ;; *) die "the class is control or data" ;; esac
    round=$(rows | awk -F'\t' -v u="$1" '$2 == u { print $11 }' | sort -n | tail -1)
    status=$(rows | awk -F'\t' -v u="$1" '$2 == u && $10 != "pending" { found = 1 } END { print found ? "active" : "pending" }')
    draw "$1" "$2" "$3" $((${round:-0} + 1)) "$status"
    ;;

  *)
    die "usage: draw.sh [UNIT control|data COUNT [FILE_PATTERN [TEXT_PATTERN]]]"
    ;;
esac
