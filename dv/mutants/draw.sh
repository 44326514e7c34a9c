#!/usr/bin/env bash
# Mutant draw and table upkeep
set -euo pipefail

cd "$(dirname "$0")/../.."

TABLE=dv/mutants/table.tsv
SEED_FILE=dv/mutants/seed
TOTAL=30
COLUMNS="id	unit	file	line	old	new	class	operator	test	status	draw	note"

die() {
  echo "draw: ERROR: $*" >&2
  exit 1
}

usage() {
  cat >&2 <<EOF
usage: draw.sh --initial [--active UNIT]...
       draw.sh --unit UNIT --class control|data --count K
       draw.sh --activate UNIT
       draw.sh --remove ID build|gone
       draw.sh --set ID waived|equivalent REASON
       draw.sh --scan [UNIT]
EOF
  exit 1
}

# List the unit folders
list_units() {
  local folder
  for folder in rtl/*/; do
    folder=${folder%/}
    case "${folder#rtl/}" in
      common | include | sva) ;;
      *) echo "${folder#rtl/}" ;;
    esac
  done
}

unit_files() {
  find "rtl/$1" -maxdepth 1 -name '*.v' | LC_ALL=C sort
}

# Name the unit test of each file, several joined by commas
test_for() {
  case "$1" in
    rtl/llr/*) echo unit-llr ;;
    rtl/siso/*) echo unit-siso ;;
    rtl/pi/*) echo test-pi ;;
    rtl/bm/*) echo test-bm ;;
    rtl/engine/* | rtl/ctl/ftd_ctl_seq.v) echo test-engine ;;
    rtl/ring/* | rtl/ctl/ftd_ctl_sched.v) echo test-ring-large,test-ring-small ;;
    rtl/in/*) echo unit-in,unit-sync ;;
    rtl/sync/*) echo unit-sync ;;
    rtl/out/*) echo test-out-large,test-out-small ;;
    rtl/csr/*) echo test-csr-large,test-csr-small ;;
    *) return 1 ;;
  esac
}

# Candidate faults as file, line, class, operator, old and new text, then a LOGIC
# line with the logic line count of each file
read -r -d '' SCANNER <<'PERL' || true
use strict;
use warnings;

my $control_lhs = qr/(?:state|valid|ready|_en\b|enable|start|done|last|first|busy|full|empty|count|_cnt|ptr|pointer|phase|pending|stall|idle|free|flush|restart|release|_sel\b|final|sent|_open|_c2\b|_ev_|decide|active|stop|pop|push|token|hold|wait|run\b|_run_|event|pulse|error|err\b|abandon|match|hit|refus|clear|tick|advance|more\b|reading|writing|finishing|close|take|eligible|claim|primed|fire|_met\b|irq|pass\b|fail|issue|loaded|loss|limit|predict|located|early|_ge\b|less|inflight|fixed|invert|polarity|correct|syndrome_zero|_we\b|_req|_ack|grant|_hit|index|bank|window|half|wrap|head|lock|miss|_seq|iter|quiesce|accept|drop|commit|apply|mode)/;
my $enable_lhs = qr/(?:_valid|_ready|_en|_enable|_we|_start|_load|_restart|_flush|_release|_done|_req|_push|_pop|_wr|_rd|_accept|_apply|_commit|_clear)(?:_s\d+)?$/;
my $skip_start = qr/^(?:input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|function|endfunction|task|endtask|always|initial|generate|endgenerate|for|`\w+)\b/;

sub tokenize {
  my ($code) = @_;
  my @tokens;
  pos($code) = 0;
  while (pos($code) < length $code) {
    next if $code =~ /\G\s+/gc;
    my $start = pos($code);
    if ($code =~ /\G(\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*)/gc) {
      push @tokens, { type => 'num', text => $1, at => $start };
    } elsif ($code =~ /\G([A-Za-z_][\w\$]*|`\w+|\$\w+)/gc) {
      push @tokens, { type => 'id', text => $1, at => $start };
    } elsif ($code =~ /\G(===|!==|<<<|>>>|==|!=|<=|>=|<<|>>|&&|\|\||~\^|\^~|~&|~\||\+:|-:|[-+*\/%&|^~!<>?:=(){}\[\],;.#@'])/gc) {
      push @tokens, { type => 'op', text => $1, at => $start };
    } else {
      $code =~ /\G./gc;
      push @tokens, { type => 'other', text => substr($code, $start, 1), at => $start };
    }
  }
  return @tokens;
}

sub operand_end {
  my ($token) = @_;
  return 0 unless $token;
  return 1 if $token->{type} eq 'num' || $token->{type} eq 'id';
  return $token->{text} =~ /^[)\]}]$/ ? 1 : 0;
}

# Constant plus one, in the width and base of the literal
sub increment {
  my ($text) = @_;
  if ($text =~ /^\d[\d_]*$/) {
    (my $digits = $text) =~ s/_//g;
    return $digits + 1;
  }
  return undef unless $text =~ /^(\d+)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)$/;
  my ($width, $signed, $base, $digits) = ($1, $2, $3, $4);
  $digits =~ s/_//g;
  return undef if $width > 48;
  my %radix = (b => 2, o => 8, d => 10, h => 16);
  my $radix = $radix{lc $base};
  my $value = 0;
  for my $digit (split //, lc $digits) {
    my $v = index('0123456789abcdef', $digit);
    return undef if $v < 0 || $v >= $radix;
    $value = $value * $radix + $v;
  }
  $value = ($value + 1) % (2**$width);
  my $out;
  if ($radix == 2) {
    $out = sprintf('%b', $value);
  } elsif ($radix == 8) {
    $out = sprintf('%o', $value);
  } elsif ($radix == 16) {
    $out = sprintf('%x', $value);
    $out = uc $out if $digits =~ /[A-F]/;
  } else {
    $out = sprintf('%d', $value);
  }
  $out = ('0' x (length($digits) - length($out))) . $out if $radix != 10 && length($out) < length($digits);
  return "$width'$signed$base$out";
}

# Index of the token that closes the one at $open
sub matching {
  my ($tokens, $open) = @_;
  my %pair = ('(' => ')', '[' => ']', '{' => '}');
  my $depth = 0;
  for my $i ($open .. $#$tokens) {
    my $text = $tokens->[$i]{text};
    next unless $tokens->[$i]{type} eq 'op';
    $depth++ if $text =~ /^[(\[{]$/;
    $depth-- if $text =~ /^[)\]}]$/;
    return $i if $depth == 0;
  }
  return -1;
}

for my $file (@ARGV) {
  open(my $handle, '<', $file) or die "cannot read $file\n";
  my @lines = <$handle>;
  close($handle);
  chomp @lines;

  my ($in_header, $in_block, $in_cond, $reset_depth) = (0, 0, 0, 0);
  my $lhs = '';
  my $logic = 0;
  for my $number (1 .. scalar @lines) {
    my $line = $lines[$number - 1];

    # Strip comments, and give up on lines that carry a block comment
    if ($in_block) {
      $in_block = 0 if $line =~ /\*\//;
      next;
    }
    if ($line =~ /\/\*/) {
      $in_block = 1 unless $line =~ /\/\*.*\*\//;
      next;
    }
    (my $code = $line) =~ s/\/\/.*$//;
    next if $code =~ /^\s*$/;
    next if $line =~ /\t/;

    # Module headers and declarations
    if ($code =~ /^\s*module\b/) {
      $in_header = 1;
    }
    if ($in_header) {
      $in_header = 0 if $code =~ /^\s*\)\s*;/;
      next;
    }
    (my $trimmed = $code) =~ s/^\s+//;

    # Follow the reset arm of each flop
    my $in_reset = 0;
    if ($reset_depth > 0) {
      my $depth = $reset_depth;
      (my $rest = $trimmed) =~ s/^end\b// and $depth--;
      $in_reset = $depth > 0 ? 1 : 0;
      $depth++ while $rest =~ /\bbegin\b/g;
      $depth-- while $rest =~ /\bend\b/g;
      $reset_depth = $in_reset ? $depth : 0;
    }
    if ($trimmed =~ /^if\s*\(\s*[!~]\s*rst_n\s*\)\s*begin$/) {
      $reset_depth = 1;
      next;
    }
    next if $trimmed =~ $skip_start;
    next if $trimmed =~ /^(?:end|else|begin|endcase|\s)*$/;
    next if $trimmed =~ /^(?:end|begin)\s*:\s*\w+$/;
    next if $trimmed =~ /^\.\w+\(\s*[\w\[\]:+\-*]*\s*\),?\s*$/;
    next if $trimmed =~ /^(?:\)|\))\s*[,;(]?\s*$/;
    $logic++;

    my @tokens = tokenize($code);
    next unless @tokens;

    # Statement context: a new assignment names its target
    my $cond_line = $trimmed =~ /^(?:end\s+)?(?:else\s+)?if\s*\(/ ? 1 : 0;
    my $case_label = 0;
    if ($trimmed =~ /^(?:assign\s+)?([\w\[\]:+\-*\s]+?|\{[^}]*\})\s*(?:<=|=)(?!=)/ && !$cond_line) {
      my $target = $1;
      $lhs = $target unless $target =~ /^(?:if|case|casez)\b/;
    }
    if ($trimmed =~ /^(?:[\w']+\s*,\s*)*[\w']+\s*:(?![:=])\s*(.*)$/ && $trimmed !~ /\?/) {
      $case_label = 1;
      my $rest = $1;
      $lhs = $1 if $rest =~ /^([\w\[\]:+\-*]+)\s*(?:<=|=)(?!=)/;
    }
    my $continued_cond = $in_cond;
    if ($cond_line || $in_cond) {
      my $depth = $in_cond ? 1 : 0;
      for my $token (@tokens) {
        $depth++ if $token->{text} eq '(';
        $depth-- if $token->{text} eq ')';
      }
      $in_cond = ($cond_line ? $depth > 0 : $depth > 0) ? 1 : 0;
      $in_cond = 0 if $depth <= 0;
    }

    # Elaboration-time lines (parameters only) carry no logic fault
    (my $named = $code) =~ s/\bbegin\s*:\s*\w+//;
    my $has_signal = grep { $_->{type} eq 'id' && $_->{text} =~ /[a-z]/ && $_->{text} !~ /^(?:if|else|begin|end|case|casez|default|assign)$/ } tokenize($named);
    next unless $has_signal;
    if ($trimmed =~ /^(?:end\s+)?(?:else\s+)?if\s*\((.*)\)/) {
      my $condition = $1;
      next unless grep { $_->{type} eq 'id' && $_->{text} =~ /[a-z]/ } tokenize($condition);
    }
    next if $trimmed =~ /^\.[A-Z]/;

    # Protected regions: range selects, literals inside any select, replication counts
    my @in_range = (0) x @tokens;
    my @in_select = (0) x @tokens;
    for my $i (0 .. $#tokens) {
      next unless $tokens[$i]{text} eq '[' && $tokens[$i]{type} eq 'op';
      my $close = matching(\@tokens, $i);
      $close = $#tokens if $close < 0;
      my ($depth, $range, $signal) = (0, 0, 0);
      for my $j ($i + 1 .. $close - 1) {
        my $text = $tokens[$j]{text};
        $depth++ if $text =~ /^[(\[{]$/;
        $depth-- if $text =~ /^[)\]}]$/;
        $range = 1 if $depth == 0 && $text eq ':';
        $signal = 1 if $tokens[$j]{type} eq 'id' && $text =~ /[a-z]/;
      }
      $range = 1 unless $signal;
      for my $j ($i .. $close) {
        $in_select[$j] = 1;
        $in_range[$j] = 1 if $range;
      }
    }
    for my $i (0 .. $#tokens) {
      next unless $tokens[$i]{text} eq '{';
      my $depth = 0;
      for my $j ($i + 1 .. $#tokens) {
        my $text = $tokens[$j]{text};
        last if $depth == 0 && ($text eq ',' || $text eq '}');
        if ($depth == 0 && $text eq '{') {
          $in_range[$_] = 1 for $i + 1 .. $j - 1;
          last;
        }
        $depth++ if $text =~ /^[(\[]$/;
        $depth-- if $text =~ /^[)\]]$/;
      }
    }

    # Non-blocking assignment arrows are not comparisons
    my %arrow;
    for my $i (0 .. $#tokens) {
      next unless $tokens[$i]{text} eq '<=';
      my $j = $i - 1;
      $j-- while $j >= 0 && $tokens[$j]{text} eq ']' && do {
        my $depth = 0;
        my $k = $j;
        for (; $k >= 0; $k--) {
          $depth++ if $tokens[$k]{text} eq ']';
          $depth-- if $tokens[$k]{text} eq '[';
          last if $depth == 0;
        }
        $j = $k;
        1;
      };
      if ($j >= 0 && $tokens[$j]{text} eq '}') {
        my $depth = 0;
        for (; $j >= 0; $j--) {
          $depth++ if $tokens[$j]{text} eq '}';
          $depth-- if $tokens[$j]{text} eq '{';
          last if $depth == 0;
        }
        $j--;
      } elsif ($j >= 0 && $tokens[$j]{type} eq 'id') {
        $j--;
      } else {
        next;
      }
      $arrow{$i} = 1 if $j < 0 || $tokens[$j]{text} =~ /^(?::|;|\)|begin|else)$/;
    }

    my $compare = 0;
    my @faults;
    my $splice = sub {
      my ($token, $text) = @_;
      my $new = substr($line, 0, $token->{at}) . $text . substr($line, $token->{at} + length $token->{text});
      return $new;
    };
    my $constant = sub {
      my ($token) = @_;
      return 0 unless $token;
      return 1 if $token->{type} eq 'num';
      return $token->{type} eq 'id' && $token->{text} !~ /[a-z]/ ? 1 : 0;
    };
    for my $i (0 .. $#tokens) {
      my $token = $tokens[$i];
      my $text = $token->{text};
      my $binary = operand_end($i > 0 ? $tokens[$i - 1] : undef);
      my ($before, $after) = ($i > 0 ? $tokens[$i - 1] : undef, $tokens[$i + 1]);

      # Operations between two constants are settled at elaboration
      next if $token->{type} eq 'op' && $binary && $constant->($before) && $constant->($after);
      if ($token->{type} eq 'num') {
        next if $before && $before->{type} eq 'op' && $i > 1 && operand_end($tokens[$i - 2])
          && $constant->($tokens[$i - 2]) && $before->{text} !~ /^[,({?:]$/;
        next if $after && $after->{type} eq 'op' && $constant->($tokens[$i + 2])
          && $after->{text} !~ /^[,)}?:;]$/;
      }
      if ($token->{type} eq 'op' && !$arrow{$i}) {
        $compare = 1 if $binary && $text =~ /^(?:==|!=|<|<=|>|>=)$/;
      }
      next if $in_range[$i];
      if ($token->{type} eq 'num') {
        next if $in_select[$i] || $text =~ /^'/;
        my $new = increment($text);
        push @faults, ['const-inc', $splice->($token, $new)] if defined $new;
        next;
      }
      next unless $token->{type} eq 'op';
      if ($text eq '==' || $text eq '!=') {
        push @faults, ['eq-ne', $splice->($token, $text eq '==' ? '!=' : '==')];
      } elsif ($binary && !$arrow{$i} && $text =~ /^(?:<|<=|>|>=)$/) {
        my %swap = ('<' => '<=', '<=' => '<', '>' => '>=', '>=' => '>');
        push @faults, ['lt-le', $splice->($token, $swap{$text})];
      } elsif ($binary && ($text eq '+' || $text eq '-')) {
        push @faults, ['add-sub', $splice->($token, $text eq '+' ? '-' : '+')];
      } elsif ($binary && $text =~ /^(?:&|\||&&|\|\|)$/) {
        my %swap = ('&' => '|', '|' => '&', '&&' => '||', '||' => '&&');
        push @faults, ['and-or', $splice->($token, $swap{$text})];
      } elsif ($binary && $text =~ /^(?:\^|~\^|\^~)$/) {
        push @faults, ['xor-xnor', $splice->($token, $text eq '^' ? '~^' : '^')];
      } elsif (!$binary && ($text eq '~' || $text eq '!')) {
        push @faults, ['drop-not', $splice->($token, '')];
      } elsif (!$binary && $text =~ /^~[&|^]$/) {
        push @faults, ['drop-not', $splice->($token, substr($text, 1))];
      }
    }

    # Invert a whole condition held on one line
    if ($line =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$/) {
      my ($head, $condition, $tail) = ($1, $2, $3 // '');
      my $depth = 0;
      my $balanced = 1;
      for my $char (split //, $condition) {
        $depth++ if $char eq '(';
        $depth-- if $char eq ')';
        $balanced = 0 if $depth < 0;
      }
      if ($balanced && $depth == 0) {
        push @faults, ['invert-if', "$head(!($condition))$tail"];
        if ($condition =~ /^\w+$/ && $condition =~ $enable_lhs) {
          push @faults, ['stuck-0', "$head(1'b0)$tail"];
          push @faults, ['stuck-1', "$head(1'b1)$tail"];
        }
      }
    }

    # Swap the arms of a one-line multiplexer
    if ($code =~ /;\s*$/) {
      my ($depth, @question, @colon) = (0);
      for my $i (0 .. $#tokens) {
        my $text = $tokens[$i]{text};
        $depth++ if $text =~ /^[(\[{]$/;
        $depth-- if $text =~ /^[)\]}]$/;
        push @question, $i if $depth == 0 && $text eq '?';
        push @colon, $i if $depth == 0 && $text eq ':';
      }
      if (@question == 1 && @colon == 1 && $colon[0] > $question[0]) {
        my $first = $tokens[$question[0] + 1]{at};
        my $middle_end = $tokens[$colon[0]]{at};
        my $second = $tokens[$colon[0] + 1]{at};
        my $semicolon = rindex($code, ';');
        my $arm_true = substr($line, $first, $middle_end - $first);
        my $arm_false = substr($line, $second, $semicolon - $second);
        $arm_true =~ s/\s+$//;
        $arm_false =~ s/\s+$//;
        if ($arm_true ne $arm_false) {
          push @faults, ['swap-mux', substr($line, 0, $first) . "$arm_false : $arm_true" . substr($line, $semicolon)];
        }
      }
    }

    # Hold an enable at a constant
    if ($line =~ /^(\s*(?:assign\s+)?)(\w+)(\s*(?:<=|=)\s*)(.+);(\s*)$/) {
      my ($head, $target, $arrow, $value) = ($1, $2, $3, $4);
      if ($target =~ $enable_lhs && $value !~ /^\d*'[sSbBdDhHoO0-9a-fA-F_]+$/ && $value !~ /^\{/) {
        push @faults, ['stuck-0', "$head$target${arrow}1'b0;"];
        push @faults, ['stuck-1', "$head$target${arrow}1'b1;"];
      }
    }

    # Control lines: conditions, case labels, comparisons, handshakes, states and counters
    (my $target = $lhs) =~ s/\[[^\]]*\]//g;
    my $control = $cond_line || $continued_cond || $case_label || $compare || $target =~ $control_lhs ? 1 : 0;
    if ($lhs =~ /^\s*(\w+)/) {
      my $name = quotemeta $1;
      $control = 1 if $code =~ /\b$name\s*[-+]\s*[\d{]/ && $code =~ /(?:<=|=)/;
    }
    my $class = $control ? 'control' : 'data';

    # Datapath reset values are don't-cares, since only control state must be reset
    next if $in_reset && !$control;

    my %seen;
    for my $fault (@faults) {
      my ($operator, $new) = @$fault;
      next if $new eq $line || $seen{$new}++;
      print join("\t", $file, $number, $class, $operator, $line, $new), "\n";
    }

    $lhs = '' if $code =~ /;\s*$/;
  }
  print join("\t", 'LOGIC', $file, $logic), "\n";
}
PERL

scan() {
  perl -e "$SCANNER" "$@"
}

# Derive a fixed byte stream for shuf from the seed and a key
stream() {
  local key counter=0 file=$2
  key="$(cat "$SEED_FILE"):$1"
  : > "$file.hex"
  while [ $counter -lt 64 ]; do
    printf '%s:%d' "$key" "$counter" | sha256sum | cut -c1-64 >> "$file.hex"
    counter=$((counter + 1))
  done
  perl -ne 'chomp; print pack("H*", $_)' "$file.hex" > "$file"
  rm -f "$file.hex"
}

table_rows() {
  [ -f "$TABLE" ] || return 0
  grep -v '^#' "$TABLE" | tail -n +2 || true
}

next_id() {
  local highest
  highest=$( { table_rows | cut -f1; grep -o '^# removed M[0-9]*' "$TABLE" 2>/dev/null | cut -d' ' -f3 || true; } \
    | sed 's/^M0*//' | grep -E '^[0-9]+$' | sort -n | tail -1 || true)
  echo $((${highest:-0} + 1))
}

write_header() {
  cat > "$TABLE" <<EOF
# Mutation table. Every row is a deliberate one-line bug, put in on purpose to test
# the tests. run.sh applies each one to a copy of rtl/ in the build folder, never to
# the RTL itself. Rows are drawn by draw.sh and only added; a row leaves only when
# it does not build or its line is gone. Status and note are the only columns edited.
$COLUMNS
EOF
}

# Draw and append rows for one unit and class
draw_rows() {
  local unit=$1 class=$2 count=$3 status=$4 draw=$5
  local work candidates picked file line test id old new operator
  work=$(mktemp -d)
  unit_files "$unit" > "$work/files"
  [ -s "$work/files" ] || die "unit $unit has no RTL under rtl/$unit"

  # Candidate faults of the unit, less the lines already in the table
  scan $(cat "$work/files") | grep -v '^LOGIC' > "$work/faults" || true
  table_rows | awk -F'\t' '{ print $3 "\t" $5 }' > "$work/taken"
  awk -F'\t' -v class="$class" '
    FILENAME == ARGV[1] { taken[$0] = 1; next }
    $3 == class && !(($1 "\t" $5) in taken) { print $1 "\t" $2 }' \
    "$work/taken" "$work/faults" | LC_ALL=C sort -u -t$'\t' -k1,1 -k2,2n > "$work/lines"
  candidates=$(wc -l < "$work/lines")
  [ "$candidates" -ge "$count" ] ||
    die "unit $unit has $candidates $class candidate lines, $count needed"

  # Draw the lines, then an operator and one of its faults for each
  stream "$unit:$class:$draw" "$work/stream"
  shuf -n "$count" --random-source="$work/stream" "$work/lines" |
    LC_ALL=C sort -t$'\t' -k1,1 -k2,2n > "$work/picked"
  echo "draw: $unit $class, draw $draw: $count of $candidates lines"
  while IFS=$'\t' read -r file line; do
    awk -F'\t' -v f="$file" -v l="$line" '$1 == f && $2 == l' "$work/faults" > "$work/choices"
    old=$(head -1 "$work/choices" | cut -f5)
    stream "operator:$file:$line:$old" "$work/stream"
    operator=$(cut -f4 "$work/choices" | sort -u | shuf -n 1 --random-source="$work/stream")
    stream "$file:$line:$old" "$work/stream"
    picked=$(awk -F'\t' -v o="$operator" '$4 == o' "$work/choices" | shuf -n 1 --random-source="$work/stream")
    operator=$(cut -f4 <<< "$picked")
    new=$(cut -f6 <<< "$picked")
    test=$(test_for "$file") || die "no unit test is known for $file"
    id=$(printf 'M%03d' "$(next_id)")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
      "$id" "$unit" "$file" "$line" "$old" "$new" "$class" "$operator" "$test" "$status" "$draw" "-" \
      >> "$TABLE"
    echo "draw: $id $file:$line $operator"
  done < "$work/picked"
  rm -rf "$work"
}

# Count logic lines per unit
logic_lines() {
  local unit
  for unit in $(list_units); do
    printf '%s\t%s\n' "$unit" "$(scan $(unit_files "$unit") | awk -F'\t' '$1 == "LOGIC" { sum += $3 } END { print sum + 0 }')"
  done
}

# Share the rows by largest remainder and alternate the odd ones between classes
allocate() {
  logic_lines | awk -F'\t' -v total="$TOTAL" '
    { unit[NR] = $1; lines[NR] = $2; sum += $2 }
    END {
      for (i = 1; i <= NR; i++) {
        exact = total * lines[i] / sum
        share[i] = int(exact)
        rest[i] = exact - share[i]
        given += share[i]
      }
      while (given < total) {
        best = 0
        for (i = 1; i <= NR; i++)
          if (best == 0 || rest[i] > rest[best]) best = i
        share[best]++
        rest[best] = -1
        given++
      }
      odd = 0
      for (i = 1; i <= NR; i++) {
        control = int(share[i] / 2)
        data = control
        if (share[i] % 2) {
          if (odd % 2 == 0) control++
          else data++
          odd++
        }
        printf "%s\t%d\t%d\t%d\n", unit[i], lines[i], control, data
      }
    }'
}

unit_status() {
  local unit=$1
  shift
  local active
  for active in "$@"; do
    [ "$active" = "$unit" ] && { echo active; return; }
  done
  echo pending
}

# Rewrite the status and note of one row
set_fields() {
  local id=$1 status=$2 note=$3
  grep -q "^$id	" "$TABLE" || die "no row $id"
  awk -F'\t' -v OFS='\t' -v id="$id" -v status="$status" -v note="$note" '
    /^#/ || $1 != id { print; next }
    { $10 = status; if (note != "") $12 = note; print }' "$TABLE" > "$TABLE.new"
  mv "$TABLE.new" "$TABLE"
}

[ -f "$SEED_FILE" ] || die "seed file $SEED_FILE is missing"
[ $# -ge 1 ] || usage

case "$1" in
  --initial)
    shift
    actives=()
    while [ $# -gt 0 ]; do
      [ "$1" = "--active" ] && [ $# -ge 2 ] || die "unknown option $1"
      actives+=("$2")
      shift 2
    done
    if [ -n "$(table_rows)" ]; then
      die "$TABLE already has rows; later draws only add rows (use --unit)"
    fi
    write_header
    allocation=$(mktemp)
    allocate > "$allocation"
    echo "draw: unit, logic lines, control rows, data rows"
    cat "$allocation"
    while IFS=$'\t' read -r unit lines control data; do
      status=$(unit_status "$unit" "${actives[@]}")
      [ "$control" -eq 0 ] || draw_rows "$unit" control "$control" "$status" 1
      [ "$data" -eq 0 ] || draw_rows "$unit" data "$data" "$status" 1
    done < "$allocation"
    rm -f "$allocation"
    echo "draw: $(table_rows | wc -l) rows in $TABLE"
    ;;
  --unit)
    [ $# -eq 6 ] && [ "$3" = "--class" ] && [ "$5" = "--count" ] || die "usage: --unit UNIT --class CLASS --count K"
    unit=$2 class=$4 count=$6
    case "$class" in control | data) ;; *) die "class must be control or data" ;; esac
    [ -d "rtl/$unit" ] || die "no unit $unit under rtl/"
    [ -f "$TABLE" ] || die "$TABLE is missing; run --initial first"
    draws=$(table_rows | awk -F'\t' -v u="$unit" '$2 == u { print $11 }' | sort -n | tail -1)
    status=pending
    if table_rows | awk -F'\t' -v u="$unit" '$2 == u && $10 != "pending" { found = 1 } END { exit !found }'; then
      status=active
    fi
    draw_rows "$unit" "$class" "$count" "$status" $((${draws:-0} + 1))
    ;;
  --activate)
    [ $# -eq 2 ] || die "usage: --activate UNIT"
    for id in $(table_rows | awk -F'\t' -v u="$2" '$2 == u && $10 == "pending" { print $1 }'); do
      set_fields "$id" active ""
      echo "draw: $id active"
    done
    ;;
  --remove)
    [ $# -eq 3 ] || die "usage: --remove ID build|gone"
    case "$3" in build | gone) ;; *) die "a row leaves only when it does not build or its line is gone" ;; esac
    grep -q "^$2	" "$TABLE" || die "no row $2"
    grep -v "^$2	" "$TABLE" > "$TABLE.new"
    echo "# removed $2 ($3)" >> "$TABLE.new"
    mv "$TABLE.new" "$TABLE"
    echo "draw: $2 removed ($3); draw a replacement with --unit"
    ;;
  --set)
    [ $# -eq 4 ] || die "usage: --set ID waived|equivalent NOTE"
    case "$3" in waived | equivalent) ;; *) die "status must be waived or equivalent" ;; esac
    [ -n "$4" ] || die "a waived or equivalent row needs a reason"
    set_fields "$2" "$3" "$4"
    ;;
  --scan)
    if [ $# -ge 2 ]; then
      scan $(unit_files "$2")
    else
      for unit in $(list_units); do scan $(unit_files "$unit"); done
    fi
    ;;
  *)
    usage
    ;;
esac
