#!/usr/bin/env bash
# Mutant runs
set -uo pipefail

cd "$(dirname "$0")/../.." || exit 1
ROOT=$(pwd)
TABLE=dv/mutants/table.tsv
COLUMNS="id	unit	file	line	old	new	class	operator	test	status	draw	note"
BUILD=${BUILD:-build}
case "$BUILD" in
  /*) ;;
  *) BUILD="$ROOT/$BUILD" ;;
esac
WORK="$BUILD/mutants"
MAKE=${MAKE:-make}
JOBS=${MUTANT_JOBS:-1}
ROW_JOBS=${BUILD_JOBS:-2}
PATIENCE=${MUTANT_MEMORY_WAIT:-600}

# Signs of a build that failed
# Any compiler that reports a fatal error, dies or runs out of memory, a
# Verilator error and a failed link or rule all count.
BUILD_ERRORS='%Error: Exiting due to|%Error: .make |%Error: Command Failed|^[^ :]+\.(cpp|h|c):[0-9]+:[0-9]+: error:'
BUILD_ERRORS+='|fatal error|internal compiler error|Killed signal terminated program|virtual memory exhausted'
BUILD_ERRORS+='|out of memory allocating|Cannot allocate memory|std::bad_alloc|collect2: error|ccache: error'
BUILD_ERRORS+='|No rule to make target'
# Signs of a recipe stopped by a hang-up, an interrupt, SIGKILL or SIGTERM
STOPPED='\*\*\* \[[^]]*\] (Terminated|Killed|Interrupt|Hangup)$|\*\*\* \[[^]]*\] Error (129|130|137|143)$'

die() {
  echo "mutants: ERROR: $*"
  echo "mutants: FAIL"
  exit 1
}

# Check the table
[ -f "$TABLE" ] || die "$TABLE is missing"
[ "$(grep -v '^#' "$TABLE" | head -1)" = "$COLUMNS" ] || die "$TABLE does not start with the expected column names"
rows=$(grep -v '^#' "$TABLE" | tail -n +2)
[ -n "$rows" ] || die "$TABLE has no rows"
bad=$(awk -F'\t' 'NF != 12 { print $1 } $10 !~ /^(pending|active|waived|equivalent)$/ { print $1 }
  ($10 == "waived" || $10 == "equivalent") && $12 == "-" { print $1 }' <<< "$rows" | head -1)
[ -z "$bad" ] || die "row $bad needs 12 columns, a known status, and a reason if waived or equivalent"
[ -z "$(cut -f1 <<< "$rows" | sort | uniq -d)" ] || die "a row id appears twice"
[ "$(awk -F'\t' '$10 == "waived"' <<< "$rows" | wc -l)" -le 2 ] || die "more than 2 rows are waived"

# Pick the rows: the ones named, or every row that is not pending
if [ $# -gt 0 ]; then
  selected=""
  for id in "$@"; do
    row=$(awk -F'\t' -v id="$id" '$1 == id' <<< "$rows")
    [ -n "$row" ] || die "no row $id in $TABLE"
    selected+="$row"$'\n'
  done
  selected=${selected%$'\n'}
else
  selected=$(awk -F'\t' '$10 != "pending"' <<< "$rows")
fi
[ -n "$selected" ] || die "no row is selected; every row is pending"
count=$(wc -l <<< "$selected")
echo "mutants: $count rows selected, $JOBS at a time, work in $WORK"

# Snapshot the tree once, so that later edits reach no mutant
rm -rf "$WORK"
mkdir -p "$WORK/source" || die "cannot create $WORK"
git ls-files -co --exclude-standard | while IFS= read -r path; do
  [ -f "$path" ] && printf '%s\n' "$path"
done | grep -v "^${BUILD#"$ROOT"/}/" > "$WORK/files"
tar -cf - -T "$WORK/files" | tar -C "$WORK/source" -xf - || die "cannot copy the tree"
echo "mutants: source snapshot of $(wc -l < "$WORK/files") files"

# Read the memory each target needs
# MUTANT_MEMORY_NEEDS holds TARGET=MEGABYTES pairs. A row reserves the sum
# over its targets, because they build side by side, and a target not listed
# reserves as much as the largest one listed.
declare -A weight=()
largest=0
for pair in ${MUTANT_MEMORY_NEEDS:-}; do
  [[ "$pair" =~ ^([a-z0-9-]+)=([0-9]+)$ ]] || die "MUTANT_MEMORY_NEEDS holds $pair, not TARGET=MEGABYTES"
  weight[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
  [ "${BASH_REMATCH[2]}" -gt "$largest" ] && largest=${BASH_REMATCH[2]}
done
[ "$largest" -gt 0 ] || die "MUTANT_MEMORY_NEEDS gives the memory of no target"
need() {
  local total=0 target
  for target in ${1//,/ }; do
    total=$((total + ${weight[$target]:-$largest}))
  done
  echo "$total"
}

# Set the memory budget
available() {
  awk '$1 == "MemAvailable:" { print int($2 / 1024) }' /proc/meminfo
}

# Sum the memory of the processes that work in the copies
resident() {
  local total
  total=$(find /proc/[0-9]*/cwd -maxdepth 0 -lname "$WORK/*" 2> /dev/null | sed 's|cwd$|status|' |
    xargs -r awk '$1 == "VmRSS:" { total += $2 } END { print int(total / 1024) }' 2> /dev/null)
  echo "${total:-0}"
}

# Leave a share of the memory to the rest of the machine, 15% unless set
total=$(awk '$1 == "MemTotal:" { print int($2 / 1024) }' /proc/meminfo)
spare=${MUTANT_MEMORY_SPARE:-$((total * 15 / 100))}
budget=${MUTANT_MEMORY:-$(($(available) - spare))}
[[ "$spare" =~ ^[0-9]+$ ]] || die "MUTANT_MEMORY_SPARE must be a number of megabytes"
[[ "$budget" =~ ^-?[0-9]+$ ]] || die "MUTANT_MEMORY must be a number of megabytes"
echo "mutants: memory budget ${budget} MB, ${spare} MB left spare, ${ROW_JOBS} job slots per copy"

# Run targets in a copy of the snapshot, with the build folder inside it
# Every copy has the layout of the tree and the flags of make test, so the
# compiler cache finds the objects of the test builds for the clean runs and
# for every file that a fault leaves unchanged. Each copy runs its own make
# with its own job slots, and none of the calling make, because a time-out
# kills the copy's make with the slots it holds and they would never return.
run_targets() {
  local tree=$1 limit=$2 log=$3 targets=$4
  (
    cd "$tree" &&
      env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout --kill-after=30 "$limit" \
        "$MAKE" --no-print-directory -j "$ROW_JOBS" BUILD=build BUILD_JOBS="$ROW_JOBS" ${targets//,/ }
  ) > "$log" 2>&1
}

# Run every selected test on a clean copy
clean_run() {
  local targets=$1 name=${1//,/-} start seconds limit
  cp -a "$WORK/source" "$WORK/clean-$name"
  start=$(date +%s)
  if run_targets "$WORK/clean-$name" 7200 "$WORK/clean-$name.log" "$targets"; then
    seconds=$(($(date +%s) - start))
    # Allow at least 30 minutes, because a mutant's build misses the object
    # cache and the register file testbench takes minutes to compile
    limit=${MUTANT_TIMEOUT:-$((seconds * 5 > 1800 ? seconds * 5 : 1800))}
    echo "mutants: clean run of $targets passed in ${seconds}s, mutant limit ${limit}s"
  else
    limit=0
    echo "mutants: clean run of $targets FAILED, see $WORK/clean-$name.log"
  fi
  echo "$limit" > "$WORK/clean-$name.limit.tmp"
  mv "$WORK/clean-$name.limit.tmp" "$WORK/clean-$name.limit"
  rm -rf "$WORK/clean-$name"
}

# Copy, find the line, apply, run and classify one row
# A line whose old text now appears once elsewhere in the file has moved, not
# gone, so the fault is applied there and the new line number is reported.
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 targets=$6
  local dir="$WORK/$id" limit places where="" status detail start

  # Take the time limit from the clean run of the same targets
  limit=$(cat "$WORK/clean-${targets//,/-}.limit")
  mkdir -p "$dir"
  if [ "$limit" -eq 0 ]; then
    printf 'error\tclean run of %s fails\n' "$targets" > "$dir/result"
    return
  fi
  cp -a "$WORK/source" "$dir/tree"
  if [ "$(sed -n "${line}p" "$dir/tree/$file")" != "$old" ]; then
    places=$(grep -nxF -- "$old" "$dir/tree/$file" | cut -d: -f1)
    if [ -z "$places" ] || [ "$(wc -l <<< "$places")" -ne 1 ]; then
      printf 'line gone\t%s:%s no longer holds the old text%s\n' "$file" "$line" \
        "${places:+, which appears at lines $(tr '\n' ' ' <<< "$places")}" > "$dir/result"
      rm -rf "$dir/tree"
      return
    fi
    line=$places
    where=" (line moved to $line)"
  fi
  LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$dir/tree/$file"
  diff "$WORK/source/$file" "$dir/tree/$file" > "$dir/fault.diff"
  if [ "$(grep -c '^[<>]' "$dir/fault.diff")" -ne 2 ]; then
    printf 'error\tthe fault did not apply as one line\n' > "$dir/result"
    return
  fi

  # Count a kill only when a test failed
  # A build error, a time-out or a process stopped by a signal from outside
  # the test is no kill.
  start=$(date +%s)
  run_targets "$dir/tree" "$limit" "$dir/run.log" "$targets"
  status=$?
  echo $(($(date +%s) - start)) > "$dir/seconds"
  if [ $status -eq 0 ]; then
    printf 'survived\t%s passed' "$targets"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    printf 'error\twall-clock time-out after %ss' "$limit"
  elif broken=$(grep -m1 -E "$BUILD_ERRORS" "$dir/run.log"); then
    printf 'error\tdoes not build: %s' "$(cut -c1-120 <<< "$broken")"
  elif stopped=$(grep -m1 -E "$STOPPED" "$dir/run.log"); then
    printf 'error\tstopped by a signal: %s' "$(cut -c1-120 <<< "$stopped")"
  else
    detail=$(grep -m1 -E 'FAIL|watchdog|Assertion|%Error|%Fatal|mismatch|Segmentation|Aborted' "$dir/run.log" | cut -c1-120)
    printf 'killed\t%s' "${detail:-$targets exited with status $status}"
  fi > "$dir/result"
  echo "$where" >> "$dir/result"
  rm -rf "$dir/tree"
}

# Queue the clean runs and then the rows, heaviest first
# A task starts when fewer than JOBS run, its memory fits in the budget beside
# the tasks under way, and the machine has that much memory available beyond
# the spare once the tasks under way reach their reservations. A row waits for
# the clean run of its targets. A task that alone exceeds the budget runs when
# nothing else does, once the machine has its memory beyond the spare.
mapfile -t lines <<< "$selected"
queue=()
while read -r targets; do
  queue+=("$(need "$targets") clean $targets")
done < <(cut -f9 <<< "$selected" | sort -u)
for index in "${!lines[@]}"; do
  targets=$(cut -f9 <<< "${lines[$index]}")
  queue+=("$(need "$targets") row $index")
done
mapfile -t queue < <(printf '%s\n' "${queue[@]}" | sort -s -k2,2 -k1,1nr)

start_task() {
  local kind=$1 item=$2 id unit file line old new class operator targets status draw note
  if [ "$kind" = clean ]; then
    echo "mutants: clean run of $item ($megabytes MB)"
    clean_run "$item" &
    return
  fi
  IFS=$'\t' read -r id unit file line old new class operator targets status draw note <<< "${lines[$item]}"
  echo "mutants: $id start ($unit, $class, $operator, $file:$line, $targets, $megabytes MB)"
  (
    run_row "$id" "$file" "$line" "$old" "$new" "$targets"
    IFS=$'\t' read -r result detail < "$WORK/$id/result"
    seconds=$(cat "$WORK/$id/seconds" 2> /dev/null || echo 0)
    printf 'mutants: %s %-6s %-10s %-9s %5ss %s\n' "$id" "$unit" "$status" "$result" "$seconds" "$detail"
  ) &
}

declare -A running=()
reserved=0
waited=0
while [ ${#queue[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  # Start every task that fits
  headroom=""
  for slot in "${!queue[@]}"; do
    [ ${#running[@]} -lt "$JOBS" ] || break
    read -r megabytes kind item <<< "${queue[$slot]}"
    if [ "$kind" = row ]; then
      targets=$(cut -f9 <<< "${lines[$item]}")
      [ -f "$WORK/clean-${targets//,/-}.limit" ] || continue
    fi
    if [ ${#running[@]} -gt 0 ] || [ "$waited" -lt "$PATIENCE" ]; then
      [ ${#running[@]} -eq 0 ] || [ $((reserved + megabytes)) -le "$budget" ] || continue
      if [ -z "$headroom" ]; then
        unrealized=$((reserved - $(resident)))
        headroom=$(($(available) - spare - (unrealized > 0 ? unrealized : 0)))
      fi
      [ "$headroom" -ge "$megabytes" ] || continue
    fi
    start_task "$kind" "$item"
    running[$!]=$megabytes
    reserved=$((reserved + megabytes))
    [ -z "$headroom" ] || headroom=$((headroom - megabytes))
    waited=0
    unset "queue[$slot]"
  done
  queue=("${queue[@]}")

  # Wait for memory when nothing runs
  # Other work on the machine can hold the memory that the next task needs.
  # The task then starts after PATIENCE seconds, and if memory runs out its
  # row is an error, never a kill.
  if [ ${#running[@]} -eq 0 ]; then
    [ ${#queue[@]} -gt 0 ] || break
    [ $((waited % 60)) -ne 0 ] || echo "mutants: waiting for memory, $(available) MB available and $spare MB kept spare"
    sleep 10
    waited=$((waited + 10))
    continue
  fi

  # Wait for one task to end
  finished=""
  wait -n -p finished "${!running[@]}"
  [ -n "$finished" ] || die "lost track of the running tasks"
  reserved=$((reserved - running[$finished]))
  unset "running[$finished]"
done

# Tally in table order
killed=0 survived=0 errors=0 gone=0 excused=0
: > "$WORK/results.tsv"
while IFS=$'\t' read -r id unit file line old new class operator targets status draw note; do
  IFS=$'\t' read -r result detail < "$WORK/$id/result"
  seconds=$(cat "$WORK/$id/seconds" 2> /dev/null || echo 0)
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$status" "$result" "$seconds" "$detail" >> "$WORK/results.tsv"
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      [ "$status" != waived ] && [ "$status" != equivalent ] || excused=$((excused + 1))
      ;;
    "line gone") gone=$((gone + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
done <<< "$selected"

echo "mutants: $count run, $killed killed, $survived survived ($excused waived or equivalent), $errors errors, $gone lines gone"
echo "mutants: results in $WORK/results.tsv"

# List every row not killed, in table order
awk -F'\t' '$4 != "killed" { printf "mutants: not killed: %s %s, %s, %s: %s\n", $1, $2, $3, $4, $6 }' "$WORK/results.tsv"
if [ $((survived - excused + errors + gone)) -ne 0 ]; then
  echo "mutants: FAIL"
  exit 1
fi
echo "mutants: PASS"
