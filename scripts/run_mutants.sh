#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each table fault to a copy and run its test
# =============================================================================
# Usage: run_mutants.sh BUILD [ID...]   (no ID: every row)
# A mutant is killed when its test fails in simulation (a check, an assertion
# or the cycle watchdog). A mutant that does not build is reported as such.
set -uo pipefail
build=$(realpath -m "$1")
shift
table=dv/mutants/mutants.tsv
root=$(pwd)
mkdir -p "$build"
summary=$build/mutants.txt
: > "$summary"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' | cpio -pdm --quiet "$copy")
  local text
  text=$(sed -n "${line}p" "$copy/$file")
  if [[ "$text" != *"$old"* ]]; then
    echo "GONE    $id $file:$line"
    return
  fi
  local mutated=${text/"$old"/"$new"}
  printf '%s\n' "$mutated" > "$copy/.line"
  sed -i "${line}{r $copy/.line
d}" "$copy/$file"
  if make -C "$copy" --no-print-directory "$test" BUILD="$copy/build" > "$copy/run.log" 2>&1; then
    echo "SURVIVED $id $file:$line"
  elif grep -q '%Error' "$copy/run.log" && ! grep -q 'FAIL\|Assertion failed\|watchdog' "$copy/run.log"; then
    echo "NOBUILD $id $file:$line"
  else
    echo "KILLED  $id $file:$line"
  fi
}

tail -n +2 "$table" | while IFS=$'\t' read -r id file line old new test; do
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  run_one "$id" "$file" "$line" "$old" "$new" "$test" | tee -a "$summary"
done
! grep -q '^SURVIVED\|^GONE\|^NOBUILD' "$summary"
