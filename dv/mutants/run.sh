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

die() {
  echo "mutants: ERROR: $*"
  echo "mutants: FAIL"
  exit 1
}

# Environment: BUILD, MAKE, MUTANT_TIMEOUT (seconds per mutant) and MUTANT_JOBS.
# Without ids, every row that is not pending runs.

# Check the table
[ -f "$TABLE" ] || die "$TABLE is missing"
header=$(grep -v '^#' "$TABLE" | head -1)
[ "$header" = "$COLUMNS" ] || die "$TABLE does not start with the expected column names"
rows=$(grep -v '^#' "$TABLE" | tail -n +2)
[ -n "$rows" ] || die "$TABLE has no rows"
bad=$(awk -F'\t' 'NF != 12 { print NR }' <<< "$rows" | head -3 | tr '\n' ' ')
[ -z "$bad" ] || die "rows $bad of $TABLE do not have 12 columns"
duplicate=$(cut -f1 <<< "$rows" | sort | uniq -d | head -1)
[ -z "$duplicate" ] || die "row id $duplicate appears twice"
unknown=$(awk -F'\t' '$10 !~ /^(pending|active|waived|equivalent)$/ { print $1 }' <<< "$rows" | head -1)
[ -z "$unknown" ] || die "row $unknown has an unknown status"
waived=$(awk -F'\t' '$10 == "waived"' <<< "$rows" | wc -l)
[ "$waived" -le 2 ] || die "$waived rows are waived, at most 2 may be"
reasonless=$(awk -F'\t' '($10 == "waived" || $10 == "equivalent") && $12 == "-" { print $1 }' <<< "$rows" | head -1)
[ -z "$reasonless" ] || die "row $reasonless is $(awk -F'\t' -v id="$reasonless" '$1 == id { print $10 }' <<< "$rows") without a reason"

# Pick the rows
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

# Snapshot the tree once
# Every mutant and the clean run copy this snapshot, so that edits made to the
# working tree during a run cannot reach some mutants and not others.
rm -rf "$WORK"
mkdir -p "$WORK/source" || die "cannot create $WORK"
relative_build=""
case "$BUILD/" in
  "$ROOT"/*) relative_build=${BUILD#"$ROOT"/} ;;
esac
if git rev-parse --is-inside-work-tree > /dev/null 2>&1; then
  git ls-files -co --exclude-standard
else
  find . -type f -not -path './.git/*' | sed 's|^\./||'
fi | while IFS= read -r path; do
  [ -f "$path" ] || continue
  if [ -n "$relative_build" ]; then
    case "$path/" in "$relative_build"/*) continue ;; esac
  fi
  printf '%s\n' "$path"
done > "$WORK/files"
tar -cf - -T "$WORK/files" | tar -C "$WORK/source" -xf - || die "cannot copy the tree"
echo "mutants: source snapshot of $(wc -l < "$WORK/files") files"

# Run targets in a tree with its own build folder
run_targets() {
  local tree=$1 build=$2 limit=$3 log=$4 targets=$5
  (
    cd "$tree" &&
      env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
        timeout --kill-after=30 "$limit" "$MAKE" --no-print-directory BUILD="$build" ${targets//,/ }
  ) > "$log" 2>&1
}

# Tell a failed build from a failed test, since a build error is no kill
built() {
  ! grep -qE '%Error: Exiting due to [0-9]+ (error|warning)|^[^ :]+\.(cpp|h|c):[0-9]+:[0-9]+: error:|No rule to make target' "$1"
}

first_failure() {
  grep -m1 -E 'FAIL|watchdog|Assertion|%Error|%Fatal|mismatch|Segmentation|Aborted' "$1" | cut -c1-120
}

# Run every selected test on the clean snapshot
declare -A limit_for
for targets in $(cut -f9 <<< "$selected" | sort -u); do
  echo "mutants: clean run of $targets"
  mkdir -p "$WORK/clean"
  start=$(date +%s)
  run_targets "$WORK/source" "$WORK/clean/build-${targets//,/-}" 7200 "$WORK/clean/${targets//,/-}.log" "$targets"
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -ne 0 ]; then
    echo "mutants: clean run of $targets FAILED after ${seconds}s, see $WORK/clean/${targets//,/-}.log"
    limit_for[$targets]=0
    continue
  fi
  limit=${MUTANT_TIMEOUT:-$((seconds * 5))}
  [ -n "${MUTANT_TIMEOUT:-}" ] || [ "$limit" -ge 600 ] || limit=600
  limit_for[$targets]=$limit
  echo "mutants: clean run of $targets passed in ${seconds}s, mutant limit ${limit}s"
done

# Copy, check the line, apply, run and classify one row
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 targets=$7 limit=$8
  local dir="$WORK/$id" result detail actual places where status
  mkdir -p "$dir"
  if [ "$limit" -eq 0 ]; then
    printf '%s\t%s\n' error "clean run of $targets fails" > "$dir/result"
    return
  fi
  cp -a "$WORK/source" "$dir/tree"

  # Find the line, following it if edits above have moved it
  # A line whose text now appears once elsewhere in the file has moved, not gone,
  # so the fault is applied there and the new line number is reported.
  actual=$(sed -n "${line}p" "$dir/tree/$file" 2> /dev/null)
  where=""
  if [ "$actual" != "$old" ]; then
    places=$(grep -nxF -- "$old" "$dir/tree/$file" 2> /dev/null | cut -d: -f1)
    if [ -z "$places" ] || [ "$(wc -l <<< "$places")" -ne 1 ]; then
      detail="$file:$line no longer holds the old text"
      [ -z "$places" ] || detail+=", which appears at lines $(tr '\n' ' ' <<< "$places")"
      printf '%s\t%s\n' "line gone" "$detail" > "$dir/result"
      rm -rf "$dir/tree"
      return
    fi
    line=$places
    where=" (line moved to $line)"
  fi
  LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$dir/tree/$file"
  if [ "$(diff "$WORK/source/$file" "$dir/tree/$file" | grep -c '^[<>]')" -ne 2 ]; then
    printf '%s\t%s\n' error "the fault did not apply as one line" > "$dir/result"
    return
  fi
  diff "$WORK/source/$file" "$dir/tree/$file" > "$dir/fault.diff"

  run_targets "$dir/tree" "$dir/build" "$limit" "$dir/run.log" "$targets"
  status=$?
  if [ $status -eq 0 ]; then
    result=survived
    detail="$targets passed"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    result=error
    detail="wall-clock time-out after ${limit}s"
  elif ! built "$dir/run.log"; then
    result=error
    detail="does not build: $(grep -m1 -E '%Error|%Warning|error:|No rule' "$dir/run.log" | cut -c1-120)"
  else
    result=killed
    detail=$(first_failure "$dir/run.log")
    [ -n "$detail" ] || detail="$targets exited with status $status"
  fi
  printf '%s\t%s\n' "$result" "$detail$where" > "$dir/result"

  # Keep the log and the fault only
  rm -rf "$dir/tree" "$dir/build"
}

report_row() {
  local id=$1 unit=$2 status=$3
  local result detail
  IFS=$'\t' read -r result detail < "$WORK/$id/result"
  printf 'mutants: %s %-6s %-10s %-9s %s\n' "$id" "$unit" "$status" "$result" "$detail"
}

# Run the rows, MUTANT_JOBS at a time
running=0
while IFS=$'\t' read -r id unit file line old new class operator targets status draw note; do
  if [ "$running" -ge "$JOBS" ]; then
    wait -n
    running=$((running - 1))
  fi
  echo "mutants: $id start ($unit, $class, $operator, $file:$line, $targets)"
  (
    run_row "$id" "$unit" "$file" "$line" "$old" "$new" "$targets" "${limit_for[$targets]}"
    report_row "$id" "$unit" "$status"
  ) &
  running=$((running + 1))
done <<< "$selected"
wait

# Tally in table order
killed=0 survived=0 errors=0 gone=0 excused=0 failed=0
: > "$WORK/results.tsv"
while IFS=$'\t' read -r id unit file line old new class operator targets status draw note; do
  IFS=$'\t' read -r result detail < "$WORK/$id/result"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$status" "$result" "$detail" >> "$WORK/results.tsv"
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [ "$status" = waived ] || [ "$status" = equivalent ]; then
        excused=$((excused + 1))
      else
        failed=$((failed + 1))
      fi
      ;;
    "line gone")
      gone=$((gone + 1))
      failed=$((failed + 1))
      ;;
    *)
      errors=$((errors + 1))
      failed=$((failed + 1))
      ;;
  esac
done <<< "$selected"

echo "mutants: $count run, $killed killed, $survived survived ($excused waived or equivalent), $errors errors, $gone lines gone"
echo "mutants: results in $WORK/results.tsv"
if [ "$failed" -ne 0 ]; then
  echo "mutants: FAIL"
  exit 1
fi
echo "mutants: PASS"
