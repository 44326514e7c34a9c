#!/usr/bin/env bash
# Mutant equivalence proofs
set -uo pipefail

cd "$(dirname "$0")/../../.." || exit 1
ROOT=$(pwd)
TABLE=dv/mutants/table.tsv
SCRIPTS=dv/mutants/equiv
BUILD=${BUILD:-build}
case "$BUILD" in
  /*) ;;
  *) BUILD="$ROOT/$BUILD" ;;
esac
WORK="$BUILD/mutants_equiv"
LIMIT=${EQUIV_TIMEOUT:-900}

die() {
  echo "mutants-equiv: ERROR: $*"
  echo "mutants-equiv: FAIL"
  exit 1
}

# Check the tools
for tool in yosys sby eqy timeout; do
  command -v "$tool" > /dev/null || die "$tool is not on PATH"
done

# Take every row proved equivalent
[ -f "$TABLE" ] || die "$TABLE is missing"
rows=$(grep -v '^#' "$TABLE" | awk -F'\t' '$10 == "equivalent"')
[ -n "$rows" ] || die "no row of $TABLE is marked equivalent"
echo "mutants-equiv: $(wc -l <<< "$rows") rows, work in $WORK"
rm -rf "$WORK"
mkdir -p "$WORK" || die "cannot create $WORK"

passed=0
failed=""
while IFS=$'\t' read -r id unit file line old new class operator targets status draw note; do
  dir="$WORK/$id"
  mkdir -p "$dir"

  # Find the row's scripts
  scripts=$(ls "$SCRIPTS/$id".{sby,eqy} "$SCRIPTS/${id}"_*.{sby,eqy} 2> /dev/null)
  if [ -z "$scripts" ]; then
    echo "mutants-equiv: $id FAIL, no script in $SCRIPTS"
    failed+=" $id"
    continue
  fi

  # Find the old text at the row's line, or on one line of the file
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    places=$(grep -nxF -- "$old" "$file" | cut -d: -f1)
    if [ "$(grep -c . <<< "$places")" -ne 1 ]; then
      echo "mutants-equiv: $id FAIL, $file:$line does not hold the old text"
      failed+=" $id"
      continue
    fi
    line=$places
  fi

  # Copy the file as gold and apply the fault to a second copy as gate
  cp "$file" "$dir/gold.v"
  LINE=$line NEW=$new perl -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$file" > "$dir/gate.v"
  if [ "$(diff "$dir/gold.v" "$dir/gate.v" | grep -c '^[<>]')" -ne 2 ]; then
    echo "mutants-equiv: $id FAIL, the fault did not apply as one line"
    failed+=" $id"
    continue
  fi
  ln -s "$ROOT/rtl" "$dir/rtl"
  echo "mutants-equiv: $id fault on $file:$line"

  # Run each script in the row's folder
  # A proof counts only when the tool exits cleanly and reports PASS.
  for script in $scripts; do
    name=$(basename "$script")
    case "$name" in
      *.sby) command=(sby -f "$ROOT/$script" -d "${name%.*}") ;;
      *.eqy) command=(eqy -f -d "${name%.*}" "$ROOT/$script") ;;
    esac
    echo "mutants-equiv: $id running $name"
    start=$(date +%s)
    (cd "$dir" && timeout --kill-after=30 "$LIMIT" "${command[@]}") > "$dir/${name%.*}.log" 2>&1
    result=$?
    seconds=$(($(date +%s) - start))
    if [ "$result" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$dir/${name%.*}.log"; then
      echo "mutants-equiv: $id $name PASS in ${seconds}s"
      passed=$((passed + 1))
    else
      echo "mutants-equiv: $id $name FAIL (exit status $result) after ${seconds}s, see $dir/${name%.*}.log"
      tail -n 5 "$dir/${name%.*}.log"
      failed+=" $id/$name"
    fi
  done
done <<< "$rows"

echo "mutants-equiv: $passed proofs passed"
if [ -n "$failed" ]; then
  echo "mutants-equiv: failed:$failed"
  echo "mutants-equiv: FAIL"
  exit 1
fi
echo "mutants-equiv: PASS"
