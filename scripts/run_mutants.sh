#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each deliberate test bug to a copy and run its test
# =============================================================================
# Usage: run_mutants.sh BUILD PARALLEL [ID...]   (no ID: every row)
# A mutant is killed when its test fails in simulation (a check, an assertion
# or the cycle watchdog) and the same test passes on an unchanged copy. A row
# whose test is eqy is closed by an equivalence proof of its module against
# the unchanged one. A build error, a wall-clock time-out or an undecided
# proof closes nothing.
set -uo pipefail
build=$(realpath -m "$1")
parallel=$2
shift 2
table=dv/mutants/mutants.tsv
timeout_s=${MUTANT_TIMEOUT:-900}
copy_jobs=${MUTANT_COPY_JOBS:-1}
mkdir -p "$build/base"
rm -f "$build"/*.result "$build"/base/*.result

# =============================================================================
# One copy of the tree and one test in it
# =============================================================================
# Hard links are safe because every file that changes is replaced, not
# rewritten in place
make_copy() {
  local copy=$1
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -co --exclude-standard -z | grep -zv '^build/' | xargs -0 cp -l --parents -t "$copy"
}

# The model is compiled without C++ optimization, because compile time
# dominates these short runs. The settings reach Verilator's own make.
run_test() {
  local copy=$1 test=$2
  # shellcheck disable=SC2086
  timeout "$timeout_s" make -C "$copy" --no-print-directory $test BUILD="$copy/build" \
    JOBS="$copy_jobs" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 > "$copy/run.log" 2>&1
  case $? in
    0) echo PASS ;;
    124) echo TIMEOUT ;;
    *)
      if grep -q '%Error: Exiting due to\|^top-one: \|error: ' "$copy/run.log"; then
        echo NOBUILD
      elif grep -q 'FAIL\|Assertion failed\|watchdog' "$copy/run.log"; then
        echo FAIL
      else
        echo ERROR
      fi
      ;;
  esac
}

# Key of a test command, for its baseline
test_key() {
  printf '%s' "$1" | cksum | cut -d' ' -f1
}

# =============================================================================
# Baseline of one test, on an unchanged copy
# =============================================================================
run_base() {
  local test=$1 key copy
  key=$(test_key "$test")
  copy=$build/base/$key
  make_copy "$copy"
  run_test "$copy" "$test" > "$build/base/$key.result"
}

# =============================================================================
# One row
# =============================================================================
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$build/$id start result text
  start=$(date +%s)
  make_copy "$copy"
  cp --remove-destination "$file" "$copy/$file"

  text=$(sed -n "${line}p" "$copy/$file")
  if [[ "$text" != *"$old"* ]]; then
    result=GONE
  else
    printf '%s\n' "${text/"$old"/"$new"}" > "$copy/.mutant_line"
    sed -i -e "${line}r $copy/.mutant_line" -e "${line}d" "$copy/$file"
    if [ "$test" = eqy ]; then
      result=$(prove_one "$copy" "$file")
    else
      result=$(run_test "$copy" "$test")
      case $result in
        PASS) result=SURVIVED ;;
        FAIL) result=KILLED ;;
      esac
    fi
  fi
  printf '%-10s %s %s:%s %ss\n' "$result" "$id" "$file" "$line" $(($(date +%s) - start)) \
    > "$build/$id.result"
}

# Equivalence of the mutated module and the unchanged one, default build,
# as one partition with registers matched by name
prove_one() {
  local copy=$1 file=$2 top sources gate
  top=$(basename "$file" .sv)
  sources=$(grep -v '^#' rtl/ptd_default.f | tr '\n' ' ')
  gate=${sources//"$file"/"$copy/$file"}
  cat > "$copy/mutant.eqy" << EOF
[gold]
read_slang --top $top $sources
prep -top $top
memory_map

[gate]
read_slang --top $top $gate
prep -top $top
memory_map

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EOF
  if TMPDIR=/tmp timeout "$timeout_s" eqy -f -d "$copy/eqy" "$copy/mutant.eqy" \
    > "$copy/run.log" 2>&1 && grep -q 'Successfully proved designs equivalent' "$copy/run.log"; then
    echo EQUIVALENT
  else
    echo UNPROVEN
  fi
}

# One job of the pool: a baseline or a row
run_job() {
  case $1 in
    base) run_base "$2" ;;
    row) shift && run_one "$@" ;;
  esac
}
export -f make_copy run_test test_key run_base run_one prove_one run_job
export build timeout_s copy_jobs

# =============================================================================
# Baselines and rows in one parallel pool
# =============================================================================
rows=$(grep -v '^#' "$table" | tail -n +2)
selected() {
  [ $# -eq 1 ] || printf '%s\n' "${@:2}" | grep -qx "$1"
}
{
  echo "$rows" | while IFS=$'\t' read -r id file line old new kind test note; do
    selected "$id" "$@" && [ "$test" != eqy ] && echo "$test"
  done | sort -u | while IFS= read -r test; do
    printf 'base\0%s\0\0\0\0\0\0' "$test"
  done
  echo "$rows" | while IFS=$'\t' read -r id file line old new kind test note; do
    selected "$id" "$@" || continue
    printf 'row\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done
} | xargs -0 -n 7 -P "$parallel" bash -c 'run_job "$@"' _

# =============================================================================
# Verdict
# =============================================================================
# Every selected row needs a result. A kill counts only where the baseline of
# its test passed. Only KILLED and EQUIVALENT close a row, and at most two
# rows may carry a waiver with its reason in the note column.
summary=$build/mutants.txt
: > "$summary"
bad=0
waived=0
count=0
while IFS=$'\t' read -r id file line old new kind test note; do
  selected "$id" "$@" || continue
  count=$((count + 1))
  result=$(cat "$build/$id.result" 2>/dev/null || echo "MISSING    $id $file:$line")
  verdict=${result%% *}
  if [ "$verdict" = KILLED ]; then
    base=$(cat "$build/base/$(test_key "$test").result" 2>/dev/null || echo MISSING)
    if [ "$base" != PASS ]; then
      result="BASEFAIL ${result#KILLED } (unchanged copy: $base)"
      verdict=BASEFAIL
    fi
  fi
  if [[ "$note" == waived:* ]]; then
    waived=$((waived + 1))
    result="$result (waived)"
  elif [ "$verdict" != KILLED ] && [ "$verdict" != EQUIVALENT ]; then
    bad=1
  fi
  echo "$result" >> "$summary"
done <<< "$rows"
cat "$summary"

closed=$(grep -c '^KILLED\|^EQUIVALENT' "$summary")
control=$(echo "$rows" | awk -F'\t' '$6 == "control"' | wc -l)
echo "mutants: $count rows, $closed closed, $waived waived; table has $control control rows of $(echo "$rows" | wc -l)"
[ "$count" -gt 0 ] || { echo "FAIL: no mutant rows run"; exit 1; }
[ "$waived" -le 2 ] || { echo "FAIL: more than two waived mutants"; exit 1; }
[ "$bad" -eq 0 ] || { echo "FAIL: mutants not closed"; exit 1; }
echo "PASS mutants"
