#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

seed="paide-pmc mutants"
per_class=15
append=0
only_unit=""
if [ "${1:-}" = "--append" ]; then
  append=1
  per_class=${2:?usage: draw.sh [--append N [--unit UNIT]]}
  if [ "${3:-}" = "--unit" ]; then
    only_unit=${4:?usage: draw.sh [--append N [--unit UNIT]]}
  fi
fi

table=dv/mutants/mutants.tsv
dropped=dv/mutants/dropped.tsv
ops=dv/mutants/operators.tsv
work=build/mutants/draw
verilator=${VERILATOR:-verilator}

# the table is drawn once, and a later draw only appends rows with new ids
if [ -e "$table" ] && [ "$append" = 0 ]; then
  echo "draw.sh: $table exists and is drawn only once; use --append N to add rows" >&2
  exit 1
fi
if [ ! -e "$table" ] && [ "$append" = 1 ]; then
  echo "draw.sh: no $table to append to" >&2
  exit 1
fi

rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/rtl"

# unit files and unit tests present now
mapfile -t files < <(find rtl -mindepth 2 -name '*.v' \
  -not -path 'rtl/include/*' -not -path 'rtl/common/*' -not -path 'rtl/top/*' | sort)
mapfile -t tests < <(find dv/unit -mindepth 2 -maxdepth 2 -name 'tb_*.sv' | sort)
if [ ${#files[@]} -eq 0 ]; then
  echo "draw.sh: no unit RTL found" >&2
  exit 1
fi

# candidate lines: file, line, class, unit, test, operator, old text, new text
perl -e '
  use strict;
  use warnings;
  my ($ops_file, $nfiles, @args) = @ARGV;
  my @files = splice(@args, 0, $nfiles);
  my @tbs = @args;

  my @ops;
  open(my $oh, "<", $ops_file) or die "$ops_file: $!";
  while (<$oh>) {
    chomp;
    next if /^#/ || !/\S/;
    my ($name, $pat, $rep) = split /\t/;
    push @ops, [$name, qr/$pat/, $rep];
  }

  # instantiation graph, module name = file name
  my (%kids, %file_of);
  my $inst = qr/^\s*(pd_\w+)\s*(?:#|[A-Za-z_]\w*\s*\()/;
  for my $f (glob("rtl/*/*.v")) {
    (my $m = $f) =~ s{.*/|\.v$}{}g;
    $file_of{$m} = $f;
    open(my $fh, "<", $f) or die;
    while (<$fh>) { push @{$kids{$m}}, $1 if /$inst/ && $1 ne $m; }
  }
  sub reach {
    my ($m, $seen) = @_;
    return if $seen->{$m}++;
    reach($_, $seen) for @{$kids{$m} || []};
  }
  my %reach_of;
  for my $tb (@tbs) {
    (my $t = $tb) =~ s{.*/tb_|\.sv$}{}g;
    my %seen;
    open(my $fh, "<", $tb) or die;
    while (<$fh>) { reach($1, \%seen) if /$inst/ && exists $file_of{$1}; }
    $reach_of{$t} = \%seen;
  }
  sub test_of {
    my ($m) = @_;
    return "unit-$m" if $reach_of{$m} && $reach_of{$m}{$m};
    my @hit = sort { keys %{$reach_of{$a}} <=> keys %{$reach_of{$b}} or $a cmp $b }
      grep { $reach_of{$_}{$m} } keys %reach_of;
    return "unit-$hit[0]" if @hit;
    return exists $reach_of{pd_csr} ? "unit-pd_csr" : "test-top";
  }

  my $ctl = qr/vld|valid|stop|state|ptr|cnt|count|free|hold|busy|rst|full|empty|pop|push|gnt|take/i;
  my $skip = qr/^(?:input|output|inout|parameter|localparam|genvar|integer|module|endmodule|generate|endgenerate|function|endfunction|always|initial|for\b|begin|end\b|endcase|default\s*:\s*begin$|`)/;

  for my $f (@files) {
    (my $m = $f) =~ s{.*/|\.v$}{}g;
    (my $unit = $f) =~ s{^rtl/([^/]+)/.*}{pd_$1};
    my $test = test_of($m);
    open(my $fh, "<", $f) or die;
    my ($n, $hdr, $in_inst, $in_cmt, $rst_depth) = (0, 0, 0, 0, 0);
    while (my $raw = <$fh>) {
      $n++;
      chomp $raw;
      my $code = $raw;
      if ($in_cmt) { next unless $code =~ s{^.*?\*/}{}; $in_cmt = 0; }
      $code =~ s{/\*.*?\*/}{}g;
      $in_cmt = 1 if $code =~ s{/\*.*}{};
      $code =~ s{//.*}{};
      $code =~ s/^\s+|\s+$//g;
      next if $code eq "";

      if ($code =~ /^module\b/) { $hdr = 1; }
      if ($hdr) { $hdr = 0 if $code =~ /\);$/; next; }
      if ($code =~ $inst) { $in_inst = 1; }
      if ($in_inst) { $in_inst = 0 if $code =~ /\);$/; next; }
      next if $code =~ /^[.)]/;

      # track the reset branch of each always block
      my $in_reset = 0;
      if ($rst_depth > 0) {
        my $ends = () = $code =~ /\bend\b/g;
        my $begins = () = $code =~ /\bbegin\b/g;
        $rst_depth -= $ends;
        $rst_depth = $rst_depth > 0 ? $rst_depth + $begins : 0;
        $in_reset = $rst_depth > 0;
      }

      # the reset test itself is left out, since every test fails without it
      if ($code =~ /^if\s*\(\s*!\s*\w*rst\w*\s*\)\s*begin$/) {
        $rst_depth = 1;
        next;
      }

      my ($kind, $lhs) = ("", "");
      if ($code =~ /^(?:end\s+)?(?:else\s+)?if\s*\(/) {
        $kind = "cond";
      } elsif ($code =~ /^case[zx]?\s*\(/) {
        $kind = "case";
      } elsif ($code =~ $skip) {
        next;
      } elsif ($code =~ /^(?:wire|reg|logic)\b(.*?)([A-Za-z_]\w*)\s*=[^=]/) {
        $kind = "decl";
        $lhs = $2;
      } elsif ($code =~ /^(?:wire|reg|logic)\b/) {
        next;
      } elsif ($code =~ /^assign\s+(.*?)\s*=[^=]/) {
        $kind = "assign";
        $lhs = $1;
      } elsif ($code =~ /^[^?:]+:\s*(?:begin)?$/ || $code =~ /^[\w\x27{}, ]+:\s*\S.*;$/) {
        $kind = "item";
      } elsif ($code =~ /^([\w\[\]{}:+\-*.\x27 ,()]+?)\s*<?=[^=].*;$/) {
        $kind = "proc";
        $lhs = $1;
      } else {
        next;
      }

      my $class = ($kind =~ /^(?:cond|case|item)$/ || $code =~ /\?/ || $lhs =~ $ctl)
        ? "control" : "data";

      # a data register is never read before its first valid write, so its reset value is left out
      next if $in_reset && $class eq "data";

      # operators act on the expression of a declaration, never on its range
      my ($pre, $body) = ("", $code);
      if ($kind eq "decl") {
        $code =~ /^(.*?[A-Za-z_]\w*\s*=)(.*)$/;
        ($pre, $body) = ($1, $2);
      }
      my ($op, $new) = ("-", "-");
      for my $o (@ops) {
        my ($name, $re, $rep) = @$o;
        my $b = $body;
        if ($b =~ s/$re/$rep/ee && $b ne $body) {
          $op = $name;
          $new = $pre . $b;
          last;
        }
      }
      printf "%s\t%d\t%s\t%s\t%s\t%s\t%s\t%s\n", $f, $n, $class, $unit, $test, $op, $code, $new;
    }
  }
' "$ops" "${#files[@]}" "${files[@]}" "${tests[@]}" > "$work/candidates.tsv"

# lint one module of the copy, count its messages
lint_count() {
  local file=$1 module unit_f out
  module=$(basename "$file" .v)
  unit_f=$(ls "$(dirname "$file")"/*.f)
  out=$(cd "$work" && "$verilator" --lint-only -Wall -Wno-fatal +incdir+rtl/include \
    -f rtl/common/common.f -f "$unit_f" --top-module "$module" 2>&1) || { echo error; return; }
  grep -c '^%' <<<"$out" || true
}

declare -A base_lint taken
next_id=1
if [ "$append" = 1 ]; then
  while IFS=$'\t' read -r id file line _ _ _ old _; do
    [[ $id =~ ^M([0-9]+)$ ]] || continue
    taken["$file:$line"]=1
    taken["$file:$old"]=1
    [ $((10#${BASH_REMATCH[1]} + 1)) -gt $next_id ] && next_id=$((10#${BASH_REMATCH[1]} + 1))
  done < "$table"
  if [ -e "$dropped" ]; then
    while IFS=$'\t' read -r file line _; do taken["$file:$line"]=1; done < "$dropped"
  fi
else
  {
    echo "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh applies"
    echo "# to a copy of the RTL in build/mutants/, never to the design, and the named test"
    echo "# must fail on it. Drawn by dv/mutants/draw.sh with shuf seed \"$seed\"."
    printf "id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\n"
  } > "$table"
  printf "# drawn lines left out of the table\nfile\tline\tclass\treason\n" > "$dropped"
fi

rows=()
for class in control data; do
  picked=0
  while IFS=$'\t' read -r file line cls unit test op old new; do
    [ "$picked" -ge "$per_class" ] && break
    [ -n "${taken[$file:$line]:-}" ] && continue
    [ -n "${taken[$file:$old]:-}" ] && continue
    taken["$file:$line"]=1
    if [ "$op" = "-" ] || [ "$old" = "$new" ]; then
      printf "%s\t%s\t%s\t%s\n" "$file" "$line" "$cls" "no operator applies" >> "$dropped"
      continue
    fi
    if [ -z "${base_lint[$file]:-}" ]; then
      base_lint[$file]=$(lint_count "$file")
    fi

    # apply to the copy, lint, restore
    copy="$work/$file"
    cp "$copy" "$copy.orig"
    NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { /^(\s*)/; $_ = $1 . $ENV{NEW} . "\n"; }' "$copy"
    count=$(lint_count "$file")
    mv "$copy.orig" "$copy"
    if [ "$count" = error ] || [ "${base_lint[$file]}" = error ] || [ "$count" -gt "${base_lint[$file]}" ]; then
      printf "%s\t%s\t%s\t%s\n" "$file" "$line" "$cls" "mutated file fails lint ($op)" >> "$dropped"
      continue
    fi

    id=$(printf "M%02d" "$next_id")
    next_id=$((next_id + 1))
    picked=$((picked + 1))
    rows+=("$id")
    printf "%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" "$id" "$file" "$line" "$unit" "$cls" "$op" "$old" "$new" "$test" >> "$table"
    echo "$id $file:$line $cls $op"
  done < <(awk -F'\t' -v c="$class" -v u="$only_unit" '$3 == c && (u == "" || $4 == u)' "$work/candidates.tsv" \
    | shuf --random-source=<(yes "$seed"))
  if [ "$picked" -lt "$per_class" ]; then
    echo "draw.sh: only $picked $class lines could be drawn" >&2
    exit 1
  fi
done
echo "draw.sh: ${#rows[@]} rows written to $table"
