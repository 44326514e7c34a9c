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

# Share the job slots of the calling make
# Only its -j and jobserver are passed on, so that the variables given to
# the calling make never reach a copy. Without a jobserver each Verilator
# build compiles with BUILD_JOBS jobs.
slots=$(grep -oE -- '(-j[0-9]+|--jobserver-auth=[^ ]+)' <<< "${MAKEFLAGS:-}" | tr '\n' ' ')
case "$slots" in
  *--jobserver-auth=*) echo "mutants: builds and runs share the job slots of make (${slots%% *})" ;;
  *) slots="" ;;
esac

# Run targets in a copy of the snapshot, with the build folder inside it
# Every copy has the layout of the tree and the flags of make test, so the
# compiler cache finds the objects of the test builds for the clean runs and
# for every file that a fault leaves unchanged.
run_targets() {
  local tree=$1 limit=$2 log=$3 targets=$4
  (
    cd "$tree" &&
      env -u MFLAGS -u MAKELEVEL MAKEFLAGS="$slots" timeout --kill-after=30 "$limit" \
        "$MAKE" --no-print-directory BUILD=build BUILD_JOBS="${BUILD_JOBS:-2}" ${targets//,/ }
  ) > "$log" 2>&1
}

# Wait until fewer than JOBS runs are under way
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
}

# Run every selected test on a clean copy
for targets in $(cut -f9 <<< "$selected" | sort -u); do
  throttle
  echo "mutants: clean run of $targets"
  (
    name=${targets//,/-}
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
  ) &
done

# Copy, find the line, apply, run and classify one row
# A line whose old text now appears once elsewhere in the file has moved, not
# gone, so the fault is applied there and the new line number is reported.
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 targets=$6
  local dir="$WORK/$id" limit places where="" status detail start

  # Wait for the clean run of the same targets, which sets the time limit
  while [ ! -f "$WORK/clean-${targets//,/-}.limit" ]; do
    sleep 2
  done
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

  # A build error or a time-out is no kill
  start=$(date +%s)
  run_targets "$dir/tree" "$limit" "$dir/run.log" "$targets"
  status=$?
  echo $(($(date +%s) - start)) > "$dir/seconds"
  if [ $status -eq 0 ]; then
    printf 'survived\t%s passed' "$targets"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    printf 'error\twall-clock time-out after %ss' "$limit"
  elif grep -qE '%Error: Exiting due to [0-9]+ (error|warning)|^[^ :]+\.(cpp|h|c):[0-9]+:[0-9]+: error:|No rule to make target' "$dir/run.log"; then
    printf 'error\tdoes not build: %s' "$(grep -m1 -E '%Error|%Warning|error:|No rule' "$dir/run.log" | cut -c1-120)"
  else
    detail=$(grep -m1 -E 'FAIL|watchdog|Assertion|%Error|%Fatal|mismatch|Segmentation|Aborted' "$dir/run.log" | cut -c1-120)
    printf 'killed\t%s' "${detail:-$targets exited with status $status}"
  fi > "$dir/result"
  echo "$where" >> "$dir/result"
  rm -rf "$dir/tree"
}

# Run the rows, JOBS at a time, each one as soon as its clean run is done
while IFS=$'\t' read -r id unit file line old new class operator targets status draw note; do
  throttle
  echo "mutants: $id start ($unit, $class, $operator, $file:$line, $targets)"
  (
    run_row "$id" "$file" "$line" "$old" "$new" "$targets"
    IFS=$'\t' read -r result detail < "$WORK/$id/result"
    seconds=$(cat "$WORK/$id/seconds" 2> /dev/null || echo 0)
    printf 'mutants: %s %-6s %-10s %-9s %5ss %s\n' "$id" "$unit" "$status" "$result" "$seconds" "$detail"
  ) &
done <<< "$selected"
wait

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
if [ $((survived - excused + errors + gone)) -ne 0 ]; then
  echo "mutants: FAIL"
  exit 1
fi
echo "mutants: PASS"
