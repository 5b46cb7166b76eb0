#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each deliberate test bug to a copy and run its test
# =============================================================================
# Usage: run_mutants.sh BUILD PARALLEL [ID...]   (no ID: every row)
# A mutant is killed when its test fails in simulation: a check, an assertion
# or the cycle watchdog. A build error is not a kill.
set -uo pipefail
build=$(realpath -m "$1")
parallel=$2
shift 2
table=dv/mutants/mutants.tsv
mkdir -p "$build"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -co --exclude-standard | grep -v '^build/' | tar -cf - -T - | tar -xf - -C "$copy"
  local text
  text=$(sed -n "${line}p" "$copy/$file")
  if [[ "$text" != *"$old"* ]]; then
    echo "GONE     $id $file:$line"
    return
  fi
  printf '%s\n' "${text/"$old"/"$new"}" > "$copy/.mutant_line"
  sed -i -e "${line}r $copy/.mutant_line" -e "${line}d" "$copy/$file"
  if make -C "$copy" --no-print-directory "$test" BUILD="$copy/build" > "$copy/run.log" 2>&1; then
    echo "SURVIVED $id $file:$line"
  elif grep -q 'FAIL\|Assertion failed\|watchdog' "$copy/run.log"; then
    echo "KILLED   $id $file:$line"
  else
    echo "NOBUILD  $id $file:$line"
  fi
}
export -f run_one
export build

grep -v "^#" "$table" | tail -n +2 | while IFS=$'\t' read -r id file line old new test; do
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_one "$@"' _ | sort -k2 | tee "$build/mutants.txt"

waived=$(grep -c . dv/mutants/waived.txt 2>/dev/null || echo 0)
[ "$waived" -le 2 ] || { echo "FAIL: more than two waived mutants"; exit 1; }
bad=0
while read -r result id rest; do
  if [ "$result" != KILLED ] && ! grep -q "^$id " dv/mutants/waived.txt 2>/dev/null; then
    bad=1
  fi
done < "$build/mutants.txt"
[ -s "$build/mutants.txt" ] || bad=1
exit $bad
