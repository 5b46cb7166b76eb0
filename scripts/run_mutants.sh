#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each deliberate test bug to a copy and run its test
# =============================================================================
# Usage: run_mutants.sh BUILD PARALLEL [ID...]   (no ID: every row)
# A mutant is killed when its test fails in simulation: a check, an assertion
# or the cycle watchdog. A row whose test is eqy is closed by an equivalence
# proof of its module against the unchanged one. A build error, a wall-clock
# time-out or an undecided proof closes nothing.
set -uo pipefail
build=$(realpath -m "$1")
parallel=$2
shift 2
table=dv/mutants/mutants.tsv
timeout_s=${MUTANT_TIMEOUT:-900}
copy_jobs=${MUTANT_COPY_JOBS:-1}
mkdir -p "$build"
rm -f "$build"/*.result

# =============================================================================
# One row
# =============================================================================
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$build/$id start result text
  start=$(date +%s)
  rm -rf "$copy"
  mkdir -p "$copy"

  # Hard-linked tree, with its own copy of the file under test
  git ls-files -co --exclude-standard -z | grep -zv '^build/' | xargs -0 cp -l --parents -t "$copy"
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
      # The model is compiled without C++ optimization, because compile time
      # dominates these short runs. The settings reach Verilator's own make.
      # shellcheck disable=SC2086
      timeout "$timeout_s" make -C "$copy" --no-print-directory $test BUILD="$copy/build" \
        JOBS="$copy_jobs" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 > "$copy/run.log" 2>&1
      case $? in
        0) result=SURVIVED ;;
        124) result=TIMEOUT ;;
        *)
          if grep -q '%Error: Exiting due to\|^top-one: \|error: ' "$copy/run.log"; then
            result=NOBUILD
          elif grep -q 'FAIL\|Assertion failed\|watchdog' "$copy/run.log"; then
            result=KILLED
          else
            result=ERROR
          fi
          ;;
      esac
    fi
  fi
  printf '%-9s %s %s:%s %ss\n' "$result" "$id" "$file" "$line" $(($(date +%s) - start)) \
    | tee "$build/$id.result"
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
export -f run_one prove_one
export build timeout_s copy_jobs

# =============================================================================
# All rows in parallel
# =============================================================================
rows=$(grep -v '^#' "$table" | tail -n +2)
echo "$rows" | while IFS=$'\t' read -r id file line old new kind test note; do
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_one "$@"' _ > /dev/null

# =============================================================================
# Verdict
# =============================================================================
# Every selected row needs a result. Only KILLED and EQUIVALENT close a row,
# and at most two rows may carry a waiver with its reason in the note column.
summary=$build/mutants.txt
: > "$summary"
bad=0
waived=0
count=0
while IFS=$'\t' read -r id file line old new kind test note; do
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  count=$((count + 1))
  result=$(cat "$build/$id.result" 2>/dev/null || echo "MISSING   $id $file:$line")
  verdict=${result%% *}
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
