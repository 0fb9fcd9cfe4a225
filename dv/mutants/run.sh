#!/usr/bin/env bash
set -euo pipefail

# the body is one block, parsed whole, so an edit to this file during a run cannot change the run
{
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
ci=0
jobs=4
work=build/mutants
limit=1800
proof_limit=600
proofs_only=0
verdicts=""
producer=""
units=()
tests=()
ids=()
while [ $# -gt 0 ]; do
  case "$1" in
    --ci) ci=1 ;;
    --jobs) jobs=$2; shift ;;
    --work) work=$2; shift ;;
    --timeout) limit=$2; shift ;;
    --proof-limit) proof_limit=$2; shift ;;
    --proofs) proofs_only=1 ;;
    --verdicts) verdicts=$2; shift ;;
    --while) producer=$2; shift ;;
    --unit) units+=("$2"); shift ;;
    --test) tests+=("$2"); shift ;;
    -*) echo "run.sh: unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1") ;;
  esac
  shift
done
[ -e "$table" ] || { echo "run.sh: no $table" >&2; exit 1; }
case "$work" in /*) ;; *) work="$root/$work" ;; esac
case "$verdicts" in /* | "") ;; *) verdicts="$root/$verdicts" ;; esac

listed() {
  local want=$1
  shift
  [ $# -eq 0 ] && return 0
  local item
  for item in "$@"; do [ "$item" = "$want" ] && return 0; done
  return 1
}

# rows selected
declare -A r_file r_line r_unit r_class r_op r_old r_new r_test
rows=()
while IFS=$'\t' read -r id file line unit class op old new test; do
  [[ $id =~ ^M[0-9]+$ ]] || continue
  listed "$id" ${ids[@]+"${ids[@]}"} || continue
  listed "$unit" ${units[@]+"${units[@]}"} || continue
  listed "$test" ${tests[@]+"${tests[@]}"} || continue
  [ "$proofs_only" = 0 ] || [ -e "dv/mutants/eqy/$id.eqy" ] || continue
  rows+=("$id")
  r_file[$id]=$file
  r_line[$id]=$line
  r_unit[$id]=$unit
  r_class[$id]=$class
  r_op[$id]=$op
  r_old[$id]=$old
  r_new[$id]=$new
  r_test[$id]=$test
done < "$table"
[ ${#rows[@]} -gt 0 ] || { echo "run.sh: no rows selected" >&2; exit 1; }

# waivers: id and reason, two at most
declare -A waived
if [ -e "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    [[ $id =~ ^M[0-9]+$ ]] && waived[$id]=$reason
  done < "$waivers"
  if [ ${#waived[@]} -gt 2 ]; then
    echo "run.sh: $waivers holds ${#waived[@]} waivers, two are allowed" >&2
    exit 1
  fi
fi

# Every build keeps its modules in their own generated files (mk/mutants.mk)
# and compiles them through one ccache, so a mutant recompiles only the files of
# its faulted module. The cache is the one of the coverage unit builds when the
# caller exports it, so a row finds the unfaulted files there.
if command -v ccache >/dev/null; then
  export CCACHE_DIR="${CCACHE_DIR:-$root/build/ccache}"
  export CCACHE_BASEDIR="${CCACHE_BASEDIR:-$root}"
else
  echo "run.sh: no ccache on PATH, every build compiles in full" >&2
fi

# one snapshot of the tree, so edits made during the run do not leak in
rm -rf "$work/run"
mkdir -p "$work/run/tree"
for part in Makefile mk rtl dv model; do
  [ -e "$part" ] && cp -r "$part" "$work/run/tree/"
done
rm -rf "$work/run/tree/dv/mutants"

# build and run one test in a tree; prints pass, fail, no build or timeout
run_test() {
  local dir=$1 test=$2 log=$3 build_jobs=${4:-1} sim rc
  if [ "$test" = test-top ]; then
    sim=build/top/sim
  else
    sim=build/$test/sim
  fi
  rc=0

  # The limit is on processor time per process, so a row at low priority on a busy
  # machine is not cut off while it waits. Wall time is only a backstop.
  (cd "$dir" && ulimit -t "$limit" && timeout -k 30 "$((limit * 4))" make --no-print-directory "$test" \
    BUILD=build JOBS="$build_jobs" MUTANT_BUILD=1) > "$log" 2>&1 || rc=$?
  if [ "$rc" = 0 ]; then
    echo pass
  elif [ "$rc" = 124 ] || [ "$rc" = 137 ] || grep -q -E '^make: \*\*\* .*Error (137|152)$' "$log"; then
    echo timeout
  elif [ ! -x "$dir/$sim" ]; then
    echo "no build"
  else
    echo fail
  fi
}

first_error() {
  local line
  line=$(grep -v '^verilator ' "$1" | grep -m1 -E '%(Error|Fatal)|[Ww]atchdog|FAIL' || true)
  [ -n "$line" ] || line=$(grep -m1 -E '[1-9][0-9]* failed' "$1" || true)
  printf "%s" "${line:0:120}"
}

# processor seconds used so far by a process and its descendants, counting the
# children they have already reaped
tree_cpu() {
  perl -e '
    my ($root, $hz) = @ARGV;
    my (%parent, %ticks, %inside);
    for my $file (glob "/proc/[0-9]*/stat") {
      open(my $fh, "<", $file) or next;
      my $line = <$fh>;
      close($fh);
      next unless defined $line && $line =~ /^(\d+) \(.*\) (.*)$/s;
      my @field = split / /, $2;
      $parent{$1} = $field[1];
      $ticks{$1} = $field[11] + $field[12] + $field[13] + $field[14];
    }
    $inside{$root} = 1;
    my $grew = 1;
    while ($grew) {
      $grew = 0;
      for my $pid (keys %parent) {
        next if $inside{$pid} || !$inside{$parent{$pid}};
        $inside{$pid} = 1;
        $grew = 1;
      }
    }
    my $sum = 0;
    $sum += $ticks{$_} // 0 for keys %inside;
    printf "%d\n", $sum / $hz;
  ' "$1" "$(getconf CLK_TCK)"
}

# every process of a tree, parents first
tree_pids() {
  local pid
  echo "$1"
  for pid in $(pgrep -P "$1"); do
    tree_pids "$pid"
  done
}

# stop the whole tree first, so that no process starts another while it is killed
tree_kill() {
  local pid
  for pid in $(tree_pids "$1"); do
    kill -STOP "$pid" 2>/dev/null || true
  done
  for pid in $(tree_pids "$1"); do
    kill -KILL "$pid" 2>/dev/null || true
  done
}

# A survivor with a proof script in dv/mutants/eqy/ is checked for equivalence.
# The proof is limited by the processor time of all its processes together, so
# a busy machine makes it slower but cannot change its verdict. Wall time is
# only a backstop, as for the tests. A proof stopped at a limit proves nothing.
# The outcome goes to the row's proof file.
prove() {
  local id=$1 dir=$2 rc=0 pid used=0 begin waited=0 cpu
  [ -e "$root/dv/mutants/eqy/$id.eqy" ] || return 1
  ln -s ../tree "$dir/gold"
  rm -f "$dir/proof"
  (
    cd "$dir" || exit 1
    ulimit -t "$proof_limit"
    status=0
    eqy -j "$jobs" -f "$root/dv/mutants/eqy/$id.eqy" -d eqy || status=$?
    times > eqy.times
    exit "$status"
  ) > "$dir/eqy.log" 2>&1 &
  pid=$!
  begin=$(date +%s)
  while kill -0 "$pid" 2>/dev/null; do
    used=$(tree_cpu "$pid")
    waited=$(($(date +%s) - begin))
    if [ "$used" -ge "$proof_limit" ]; then
      tree_kill "$pid"
      echo "proof stopped at its limit of ${proof_limit}s of processor time" > "$dir/proof"
    elif [ "$waited" -ge "$((limit * 4))" ]; then
      tree_kill "$pid"
      echo "proof stopped after ${waited}s of wall time, with ${used}s of processor time used" > "$dir/proof"
    fi
    [ -e "$dir/proof" ] && break
    sleep 2
  done
  wait "$pid" 2>/dev/null || rc=$?
  [ -e "$dir/proof" ] && return 1

  # children's user and system time, as printed by times (0m12.345s 0m1.234s)
  cpu=$(awk 'NR == 2 { t = 0; for (i = 1; i <= 2; i++) { split($i, p, /[ms]/); t += p[1] * 60 + p[2] }
    printf "%d", t + 0.5 }' "$dir/eqy.times" 2>/dev/null || true)
  if [ "$rc" = 0 ] && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    echo "proved by eqy in ${cpu:-?}s of processor time, dv/mutants/eqy/$id.eqy" > "$dir/proof"
    return 0
  fi
  echo "proof failed after ${cpu:-?}s of processor time (eqy exit status $rc)" > "$dir/proof"
  return 1
}

# The baseline is either this run's own build of the unmutated snapshot, or the
# verdict the coverage step wrote for the same test, waited for while the
# coverage step is still running.
baseline() {
  local test=$1 dir="$work/run/base-$1" status
  mkdir -p "$dir"
  if [ -n "$verdicts" ]; then
    while [ ! -s "$verdicts/$test.txt" ] && [ -n "$producer" ] && kill -0 "$producer" 2>/dev/null; do
      sleep 5
    done
    if [ ! -s "$verdicts/$test.txt" ]; then
      status="no verdict"
    elif grep -q '^PASS ' "$verdicts/$test.txt"; then
      status=pass
    else
      status=fail
    fi
    cp "$verdicts/$test.txt" "$dir/test.log" 2>/dev/null || true
  else
    ln -s ../tree/Makefile ../tree/rtl ../tree/dv "$dir/"
    [ -e "$work/run/tree/mk" ] && ln -s ../tree/mk "$dir/"
    [ -e "$work/run/tree/model" ] && ln -s ../tree/model "$dir/"
    status=$(run_test "$dir" "$test" "$dir/test.log" "$base_jobs")
  fi
  printf "%s\n" "$status" > "$dir/status.tmp"
  mv "$dir/status.tmp" "$dir/status"
}

mutant() {
  local id=$1 dir="$work/run/$1" file line old new status hits detail=""
  file=${r_file[$id]}
  line=${r_line[$id]}
  old=${r_old[$id]}
  new=${r_new[$id]}
  mkdir -p "$dir"
  cp -r "$work/run/tree/rtl" "$dir/rtl"
  ln -s ../tree/Makefile ../tree/dv "$dir/"
  [ -e "$work/run/tree/mk" ] && ln -s ../tree/mk "$dir/"
  [ -e "$work/run/tree/model" ] && ln -s ../tree/model "$dir/"

  # find the line at its number, or else as the nearest line with that text when
  # no other such line is as near; a reformat by Verible only changes spacing, so
  # runs of blanks compare as one
  if [ ! -e "$dir/$file" ]; then
    printf "line gone\tfile removed\n" > "$dir/status"
    return
  fi
  hits=$(OLD="$old" LINE="$line" perl -ne '
    sub norm { my $t = shift; $t =~ s/^\s+|\s+$//g; $t =~ s/\s+/ /g; return $t; }
    $at = 1 if $. == $ENV{LINE} && norm($_) eq norm($ENV{OLD});
    push @hits, $. if norm($_) eq norm($ENV{OLD});
    END {
      @hits = sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits;
      if ($at) { print "$ENV{LINE}\n"; }
      elsif (@hits == 1 || (@hits > 1 && abs($hits[0] - $ENV{LINE}) < abs($hits[1] - $ENV{LINE}))) {
        print "$hits[0]\n";
      }
    }' "$dir/$file")
  if [ "$hits" != "$line" ]; then
    if [ -n "$hits" ]; then
      detail="moved to line $hits, "
      line=$hits
    else
      printf "line gone\tline %s no longer reads as the table says\n" "$line" > "$dir/status"
      return
    fi
  fi
  NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { /^(\s*)/; $_ = $1 . $ENV{NEW} . "\n"; }' "$dir/$file"
  if cmp -s "$dir/$file" "$work/run/tree/$file"; then
    printf "line gone\tmutation left the file unchanged\n" > "$dir/status"
    return
  fi

  status=$(run_test "$dir" "${r_test[$id]}" "$dir/test.log")
  # A row's build is some 250 MB; only its log and verdict are kept, so a
  # hundred rows fit on a small disk. The faulted source stays for eqy.
  rm -rf "$dir/build"
  case "$status" in
    pass)
      if prove "$id" "$dir"; then
        printf "equivalent\t%s\n" "${detail}$(cat "$dir/proof")"
      elif [ -e "$dir/proof" ]; then
        printf "survived\t%s\n" "${detail}test passed, $(cat "$dir/proof")"
      else
        printf "survived\t%s\n" "${detail}test passed"
      fi
      ;;
    fail) printf "killed\t%s\n" "${detail}$(first_error "$dir/test.log")" ;;
    timeout) printf "timeout\t%s\n" "${detail}limit of ${limit}s of processor time" ;;
    *) printf "no build\t%s\n" "${detail}see $dir/test.log" ;;
  esac > "$dir/status"
}

start=$(date +%s)

# Every unmutated build starts at once with all jobs. A row starts as soon as
# its own test's baseline has passed and fewer than $jobs rows are running, so
# rows of the small units run while the largest testbench still compiles.
mapfile -t needed < <(for id in "${rows[@]}"; do echo "${r_test[$id]}"; done | sort -u)
base_jobs=$jobs
for test in "${needed[@]}"; do
  baseline "$test" &
done
row_pids=()
rows_running() {
  local pid count=0
  for pid in ${row_pids[@]+"${row_pids[@]}"}; do
    kill -0 "$pid" 2>/dev/null && count=$((count + 1))
  done
  echo "$count"
}
pending=("${rows[@]}")
while [ ${#pending[@]} -gt 0 ]; do
  while [ "$(rows_running)" -ge "$jobs" ]; do
    wait -n || true
  done
  ready=""
  left=()
  for id in "${pending[@]}"; do
    status_file="$work/run/base-${r_test[$id]}/status"
    if [ -z "$ready" ] && [ -e "$status_file" ]; then
      ready=$id
    else
      left+=("$id")
    fi
  done
  if [ -z "$ready" ]; then
    [ -n "$(jobs -rp)" ] || break
    wait -n || true
    continue
  fi
  pending=(${left[@]+"${left[@]}"})
  if [ "$(cat "$work/run/base-${r_test[$ready]}/status")" = pass ]; then
    mutant "$ready" &
    row_pids+=($!)
  fi
done
wait || true

# baseline results and the time the last one took
declare -A base_ok
base_time=0
for test in "${needed[@]}"; do
  status=$(cat "$work/run/base-$test/status" 2>/dev/null || echo "no status")
  if [ "$status" = pass ]; then
    base_ok[$test]=1
  else
    echo "baseline $test: $status (log in $work/run/base-$test/test.log)"
  fi
  took=$(($(stat -c %Y "$work/run/base-$test/status" 2>/dev/null || echo "$start") - start))
  [ "$took" -gt "$base_time" ] && base_time=$took
done

# one line per row, then the totals
passed=0
failed=0
bad=0
: > "$work/run/results.tsv"
for id in "${rows[@]}"; do
  test=${r_test[$id]}
  if [ -z "${base_ok[$test]:-}" ]; then
    result="unit test failing, not run"
    detail=""
    [ "$ci" = 0 ] && bad=$((bad + 1))
  else
    result="no result"
    detail="the row's worker stopped early"
    [ -e "$work/run/$id/status" ] && IFS=$'\t' read -r result detail < "$work/run/$id/status"
    if [ "$result" = killed ] || [ "$result" = equivalent ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      if [ "$result" = survived ] && [ -n "${waived[$id]:-}" ]; then
        result="survived, waived"
        detail=${waived[$id]}
      else
        bad=$((bad + 1))
      fi
    fi
  fi
  printf "%s\t%s\t%s\t%s\t%s\t%s\n" "$id" "$test" "${r_file[$id]}:${r_line[$id]}" \
    "${r_class[$id]}" "$result" "$detail" >> "$work/run/results.tsv"
  printf "%-4s %-16s %-32s %-8s %s%s\n" "$id" "$test" "${r_file[$id]}:${r_line[$id]}" \
    "${r_class[$id]}" "$result" "${detail:+ ($detail)}"
done
echo "mutant run took $(($(date +%s) - start)) s on $jobs jobs, the last baseline passed after $base_time s"
echo "$passed passed, $failed failed"
[ "$bad" = 0 ]
exit
}
