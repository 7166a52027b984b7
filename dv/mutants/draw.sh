#!/usr/bin/env bash
# Draw the mutant table

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
units="csr ras ring cmpl seq rdma wdma spad feed array acc post"
control_count=15
data_count=15
list_only=0
counts_given=0

usage() {
  cat <<'USAGE'
usage: dv/mutants/draw.sh [-c N] [-d N] [-l]

  -c N  control lines to draw (default 15)
  -d N  datapath lines to draw (default 15)
  -l    list the candidate lines with their class and faults, draw nothing

The first draw writes dv/mutants/mutants.tsv. A later draw needs -c or -d, only
appends rows, and skips lines that the table already holds.
USAGE
}

while getopts "c:d:lh" opt; do
  case $opt in
    c) control_count=$OPTARG; counts_given=1 ;;
    d) data_count=$OPTARG; counts_given=1 ;;
    l) list_only=1 ;;
    h) usage; exit 0 ;;
    *) usage; exit 2 ;;
  esac
done

for tool in perl shuf openssl; do
  if ! command -v $tool > /dev/null; then
    echo "draw.sh: $tool not found"
    exit 1
  fi
done

# Fixed random stream for shuf, keyed by a name
random_source() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"$1" < /dev/zero 2> /dev/null
}

# Unit test that should catch a fault of one unit. The cmpl unit has no unit
# testbench, so its rows run the random simulation of its formal harness, whose
# assertions check every completion write.
unit_test() {
  case $1 in
    cmpl) echo "make fvsim-abx_fv_cmpl_queue" ;;
    seq) echo "BUILDS=small dv/unit/seq/run.sh" ;;
    spad) echo "BUILDS=small dv/unit/spad/run.sh" ;;
    acc | post) echo "CONFIGS=small dv/unit/$1/run.sh" ;;
    *) echo "BUILDS=small dv/unit/$1/run.sh" ;;
  esac
}

# Candidate scanner and fault generator
#
# Modes:
#   pool FILE...          unit, file, line, class, faults, text of every candidate
#   apply FAULT N TEXT    TEXT with the Nth site of FAULT mutated
#
# Faults, in order: eq_ne ne_eq lt_le le_lt gt_ge ge_gt land_lor lor_land
# band_bor bor_band add_sub sub_add const_flip inv_del inv_add index_off.
read -r -d '' scanner <<'PERL'
use strict;
use warnings;

my @faults = qw(eq_ne ne_eq lt_le le_lt gt_ge ge_gt land_lor lor_land band_bor
  bor_band add_sub sub_add const_flip inv_del inv_add index_off);

my $control_name = qr/(state|valid|vld|ready|rdy|(^|_)en(_|$)|enable|count|cnt|credit|
  ptr|busy|done|full|empty|pend|idle|fire|take|push|pop|(^|_)req(_|$)|ack|grant|gnt|
  start|stall|last|first|abort|clear|flush|hit|idx|head|tail|live|sel|kill|active|
  complete|held|hold|open|wait|lock|retry|retries|quiesce|outstanding|todo|err|fault|match|
  ok|bad|index|accept)/x;
my $paren = qr/(\((?:[^()]++|(?-1))*+\))/;
my $lvalue = qr/(?:[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*|\{[^}]*\})/;

my $declaration = qr/^\s*(?:(?:input|output|inout|logic|wire|reg|bit|byte|int|integer|shortint|
  longint|genvar|parameter|localparam|typedef|import|module|endmodule|package|endpackage|
  function|endfunction|task|endtask|automatic|struct|enum|union|var|signed|unsigned)\b|
  (?:\w+::)?[a-z]\w*_[te]\b(?:\s*\[[^\]]*\])*\s+[A-Za-z_]\w*)/x;

# Strip a trailing line comment
sub code_of {
  my ($text) = @_;
  $text =~ s{\s*//.*$}{};
  return $text;
}

# Mark positions inside a bracket that holds a range or part select
sub range_mask {
  my ($code) = @_;
  my @mask = (0) x length($code);
  my @open;
  for my $i (0 .. length($code) - 1) {
    my $c = substr($code, $i, 1);
    if ($c eq '[') {
      push @open, $i;
    } elsif ($c eq ']' && @open) {
      my $start = pop @open;
      my $inner = substr($code, $start + 1, $i - $start - 1);
      (my $flat = $inner) =~ s/\[[^\]]*\]//g;
      if ($flat =~ /:/) {
        $mask[$_] = 1 for $start .. $i;
      }
    }
  }
  return \@mask;
}

# Strip a leading condition or case label to reach an assignment
sub statement_of {
  my ($code) = @_;
  $code =~ s/^\s*(?:end\s+)?(?:else\s+)?//;
  $code =~ s/^if\s*$paren\s*//;
  $code =~ s/^(?:[A-Z]\w*|default|[\d']\w*)\s*:\s*(?:begin\s*)?//;
  $code =~ s/^assign\s+//;
  return $code;
}

# Offsets of non-blocking assignment operators
sub nba_offsets {
  my ($code) = @_;
  my %nba;
  while ($code =~ / <= /g) {
    my $at = $-[0];
    my $head = statement_of(substr($code, 0, $at));
    1 while $head =~ s/\[[^\[\]]*\]/_/g;
    $nba{$at} = 1 if $head =~ /^\s*$lvalue\s*$/;
  }
  return \%nba;
}

# Offsets of the assignment target, which no fault touches: a changed target
# index gives a second driver rather than a wrong value
sub target_span {
  my ($code) = @_;
  (my $flat = $code) =~ s/\]/>/g;
  $flat =~ s/\[/</g;
  return (-1, -1) unless $flat =~ /^(\s*(?:assign\s+)?)([A-Za-z_][\w.]*(?:\s*<.*?>)*(?:\.\w+)*)\s*(?:<=|=)(?!=)/;
  my ($lead, $target) = ($1, $2);
  my $depth = 0;
  for my $c (split //, $target) {
    $depth++ if $c eq '<';
    $depth-- if $c eq '>';
  }
  return (-1, -1) if $depth != 0;
  return (length($lead), length($lead) + length($target));
}

# Every site of one fault: offset, length, replacement
sub sites {
  my @found = raw_sites(@_);
  my ($start, $end) = target_span($_[1]);
  return grep { $_->[0] >= $end || $_->[0] + $_->[1] <= $start } @found;
}

sub raw_sites {
  my ($fault, $code) = @_;
  my @found;
  my $mask = range_mask($code);
  my $nba = nba_offsets($code);
  my %simple = (
    eq_ne    => [qr/(?<![=!<>])==(?!=)/, '!='],
    ne_eq    => [qr/!=(?!=)/,            '=='],
    lt_le    => [qr/ < /,                ' <= '],
    gt_ge    => [qr/ > /,                ' >= '],
    ge_gt    => [qr/ >= /,               ' > '],
    land_lor => [qr/ && /,               ' || '],
    lor_land => [qr/ \|\| /,             ' && '],
    band_bor => [qr/ & /,                ' | '],
    bor_band => [qr/ \| /,               ' & '],
    add_sub  => [qr/ \+ /,               ' - '],
    sub_add  => [qr/ - /,                ' + '],
  );
  if (exists $simple{$fault}) {
    my ($re, $new) = @{$simple{$fault}};
    my $arithmetic = $fault eq 'add_sub' || $fault eq 'sub_add';
    while ($code =~ /$re/g) {
      my ($at, $end) = ($-[0], $+[0]);
      next if $arithmetic && $mask->[$at + 1];
      push @found, [$at, $end - $at, $new];
    }
  } elsif ($fault eq 'le_lt') {
    while ($code =~ / <= /g) {
      push @found, [$-[0], 4, ' < '] unless $nba->{$-[0]};
    }
  } elsif ($fault eq 'const_flip') {
    # Flip the lowest bit of a sized literal
    while ($code =~ /(?<![\w'])(\d+)'([bdh])([0-9a-fA-F_]+)(?![\w'])/g) {
      my ($at, $end) = ($-[0], $+[0]);
      my ($width, $base, $digits) = ($1, $2, $3);
      next if $mask->[$at];
      my $new;
      if ($base eq 'b') {
        ($new = $digits) =~ s/([01])$/$1 eq '0' ? '1' : '0'/e;
      } elsif ($base eq 'd') {
        (my $plain = $digits) =~ s/_//g;
        next if length($plain) > 15;
        $new = $plain ^ 1;
      } else {
        ($new = $digits) =~ s/([0-9a-fA-F])$/sprintf('%x', hex($1) ^ 1)/e;
      }
      push @found, [$at, $end - $at, "$width'$base$new"];
    }
  } elsif ($fault eq 'inv_del') {
    while ($code =~ /(?<![!~])[!~](?=[A-Za-z_(])/g) {
      push @found, [$-[0], 1, ''];
    }
  } elsif ($fault eq 'inv_add') {
    # Invert a condition, or the value of a control signal
    if ($code =~ /^(\s*(?:end\s+else\s+)?if\s*)$paren(\s*begin)?\s*$/) {
      my ($lead, $cond) = ($1, $2);
      my $inner = substr($cond, 1, length($cond) - 2);
      push @found, [length($lead), length($cond), "(!($inner))"];
    } elsif (class_of($code) eq 'control' &&
        $code =~ /^(\s*(?:assign\s+)?($lvalue)\s*(?:=|<=)\s*)([^;]+);\s*$/) {
      my ($lead, $target, $value) = ($1, $2, $3);
      # Leave enum values and constants alone: an inverted enum does not build,
      # and a constant has its own fault. An inverted value is left to inv_del.
      if ($target !~ /state/ && $value !~ /^[A-Z][A-Z0-9_]*$/ && $value !~ /'/ &&
          $value !~ /^[!~]/) {
        my $logical = $value =~ /==|!=| < | > | >= | <= | && | \|\| |!/;
        push @found, [length($lead), length($value), $logical ? "!($value)" : "~($value)"];
      }
    }
  } elsif ($fault eq 'index_off') {
    while ($code =~ /(?<=[\w\]])\[(\d+)\]/g) {
      my ($at, $end, $index) = ($-[0], $+[0], $1);
      push @found, [$at, $end - $at, '[' . ($index > 0 ? $index - 1 : $index + 1) . ']'];
    }
  }
  return @found;
}

# Control when the line decides, or when it drives a control signal
sub class_of {
  my ($code) = @_;
  my $nba = nba_offsets($code);
  my $compare = 0;
  $compare = 1 if $code =~ /==|!=| < | > | >= | && | \|\| |!(?=[A-Za-z_(])|^\s*(?:end\s+else\s+)?if\s*\(/;
  while ($code =~ / <= /g) {
    $compare = 1 unless $nba->{$-[0]};
  }
  return 'control' if $compare;
  my $statement = statement_of($code);
  1 while $statement =~ s/\[[^\[\]]*\]//g;
  return 'control' if $statement =~ /^\s*$lvalue\s*(?:=|<=)\s*1'b[01];/;
  my $target = '';
  $target = $1 if $statement =~ /^\s*($lvalue)\s*(?:=|<=)/;
  $target = $1 if $statement =~ /^\s*\.(\w+)\s*\(/;
  return $target =~ $control_name ? 'control' : 'data';
}

# Keep lines that carry logic a fault can reach
sub candidate {
  my ($code) = @_;
  return 0 if $code =~ /^\s*$/ || $code =~ /\t/;
  return 0 if $code =~ $declaration;
  return 0 if $code =~ /\b(?:assert|assume|cover|property|endproperty|sequence|endsequence)\b/;
  return 0 if $code =~ /\$(?:display|error|fatal|warning|info)\b/;
  return 0 if $code =~ /^\s*for\s*\(/ || $code =~ /^\s*\.[A-Z][A-Z0-9_]*\s*\(/ || $code =~ /#\(/;
  (my $names = $code) =~ s/\bbegin\s*:\s*\w+//g;
  $names =~ s/\$\w+//g;
  $names =~ s/\b(?:if|else|begin|end|assign|case|unique|priority|default|logic|unsigned|signed)\b//g;
  return 0 unless $names =~ /\b[a-z]\w*/;
  return 1;
}

my $mode = shift @ARGV;
if ($mode eq 'pool') {
  for my $file (@ARGV) {
    my ($unit) = $file =~ m{^rtl/([^/]+)/};
    open(my $in, '<', $file) or die "cannot read $file\n";
    my ($skip_depth, $in_block_comment, $in_declaration, $reset_depth) = (0, 0, 0, 0);
    while (my $text = <$in>) {
      chomp $text;
      my $number = $.;
      if ($in_block_comment) {
        $in_block_comment = 0 if $text =~ m{\*/};
        next;
      }
      if ($in_declaration) {
        $in_declaration = 0 if code_of($text) =~ /;/;
        next;
      }
      if ($text =~ m{^\s*/\*} && $text !~ m{\*/}) {
        $in_block_comment = 1;
        next;
      }
      next if $text =~ m{^\s*(?://|/\*)};
      if ($text =~ /^\s*`/) {
        if ($skip_depth) {
          $skip_depth++ if $text =~ /^\s*`if(?:n?def)\b/;
          $skip_depth-- if $text =~ /^\s*`endif\b/;
        } elsif ($text =~ /^\s*`ifndef\s+SYNTHESIS\b/) {
          $skip_depth = 1;
        }
        next;
      }
      next if $skip_depth;
      my $code = code_of($text);

      # Skip the rest of a declaration that spans lines
      if ($code =~ $declaration && $code !~ /;/) {
        $in_declaration = 1;
        next;
      }

      # Track the reset branch of a register block
      my $in_reset = $reset_depth > 0;
      if ($in_reset) {
        for my $word ($code =~ /\b(begin|end)\b/g) {
          $reset_depth += $word eq 'begin' ? 1 : -1;
          last if $reset_depth == 0;
        }
      } elsif ($code =~ /^\s*if\s*\(!i_rst_n\b.*\)\s*begin\s*$/) {
        $reset_depth = 1;
      }

      # Leave out the reset condition itself: every test fails on it
      next if $code =~ /^\s*if\s*\(!i_rst_n\)\s*begin\s*$/;

      next unless candidate($code);
      my $class = class_of($code);

      # A data register's reset value is overwritten before it is read, so a
      # fault there is equivalent by construction and is left out
      next if $in_reset && $class eq 'data';
      my @applicable;
      for my $fault (@faults) {
        my $count = scalar(sites($fault, $code));
        push @applicable, "$fault:$count" if $count;
      }
      next unless @applicable;
      (my $trimmed = $text) =~ s/^\s+//;
      print join("\t", $unit, $file, $number, $class, join(',', @applicable), $trimmed), "\n";
    }
    close($in);
  }
} elsif ($mode eq 'apply') {
  my ($fault, $nth, $text) = @ARGV;
  my $code = code_of($text);
  my @found = sites($fault, $code);
  die "no site $nth of $fault\n" unless $nth >= 1 && $nth <= @found;
  my ($at, $length, $new) = @{$found[$nth - 1]};
  substr($text, $at, $length) = $new;
  print "$text\n";
} else {
  die "unknown mode $mode\n";
}
PERL

# Collect the candidate lines of every unit in a fixed order
files=()
for unit in $units; do
  while IFS= read -r file; do files+=("$file"); done < <(LC_ALL=C ls rtl/"$unit"/*.sv 2> /dev/null)
done
echo "scanning ${#files[@]} RTL files of $(echo $units | wc -w) units" >&2
pool=$(perl -e "$scanner" pool "${files[@]}") || exit 1

if [ $list_only -eq 1 ]; then
  printf '%s\n' "$pool"
  exit 0
fi

# Start the table or continue it
if [ -f "$table" ]; then
  if [ $counts_given -eq 0 ]; then
    echo "draw.sh: $table exists, give -c and -d to add rows to it"
    exit 1
  fi
  draw=$(($(grep -c '^# draw ' "$table") + 1))
  last_id=$(awk -F'\t' '/^m[0-9]+\t/ { sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0 } END { print n + 0 }' "$table")
  held=$(awk -F'\t' '/^m[0-9]+\t/ { print $3 "\t" $7 }' "$table")
else
  draw=1
  last_id=0
  held=""
  {
    echo "# Mutant table: deliberate test bugs. Each row is a one-line fault that"
    echo "# dv/mutants/run.sh applies only to a copy of the tree, never to rtl/."
    echo "# Columns: id, unit, file, line, class, fault, old text, new text, test"
    echo "# command run from the copy's root, and the waiver reason of a survivor."
    printf 'id\tunit\tfile\tline\tclass\tfault\told\tnew\ttest\twaiver\n'
  } > "$table"
fi
seed="abx-mutants-draw-$draw"
digest=$(printf '%s\n' "$pool" | sha256sum | cut -c1-16)
candidates=$(printf '%s\n' "$pool" | grep -c .)
{
  echo "# draw $draw: shuf --random-source keyed '$seed', $control_count control and $data_count data"
  echo "# lines from $candidates candidate lines (pool sha256 $digest, see draw.sh -l)"
} >> "$table"
echo "draw $draw with seed $seed"

# Drop lines that the table already holds
fresh=$(printf '%s\n' "$pool" | awk -F'\t' -v held="$held" '
  BEGIN { n = split(held, rows, "\n"); for (i = 1; i <= n; i++) seen[rows[i]] = 1 }
  !(($2 "\t" $6) in seen)')

id=$last_id
for class in control data; do
  count=$control_count
  [ "$class" = data ] && count=$data_count
  available=$(printf '%s\n' "$fresh" | awk -F'\t' -v c="$class" '$4 == c' | grep -c .)
  echo "$class: $available candidate lines, drawing $count"
  if [ "$available" -lt "$count" ]; then
    echo "draw.sh: not enough $class lines"
    exit 1
  fi

  # Draw the lines, then one fault and one site per line
  while IFS=$'\t' read -r unit file line _ applicable text; do
    key="$seed-$file-$line"
    fault_pick=$(tr ',' '\n' <<< "$applicable" | shuf -n 1 --random-source=<(random_source "$key-fault"))
    fault=${fault_pick%%:*}
    site=$(seq 1 "${fault_pick##*:}" | shuf -n 1 --random-source=<(random_source "$key-site"))
    new=$(perl -e "$scanner" apply "$fault" "$site" "$text") || exit 1
    if [ "$new" = "$text" ]; then
      echo "draw.sh: fault $fault left $file:$line unchanged"
      exit 1
    fi
    id=$((id + 1))
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$file" "$line" "$class" \
      "$fault" "$text" "$new" "$(unit_test "$unit")" >> "$table"
    printf 'm%02d %-5s %-7s %-10s %s:%s\n' "$id" "$unit" "$class" "$fault" "$file" "$line"
  done < <(printf '%s\n' "$fresh" | awk -F'\t' -v c="$class" '$4 == c' |
    shuf -n "$count" --random-source=<(random_source "$seed-$class"))
done

echo "wrote rows m$(printf '%02d' $((last_id + 1))) to m$(printf '%02d' "$id") of $table"
