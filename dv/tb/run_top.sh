#!/usr/bin/env bash
# =============================================================================
# run_top.sh : run the top-level test list and summarize
# =============================================================================
# Usage: run_top.sh LIST BUILD. TOP_JOBS sets the number of parallel runs and
# TOP_OUT the result directory.
set -u
list=$1
build=$2
known=dv/tests/known_fail.txt
jobs=${TOP_JOBS:-$(nproc)}
out=${TOP_OUT:-$build/top}
mkdir -p "$out"
rm -f "$out"/*.result

run_one() {
  local name=$1 cfg=$2 case_name=$3
  shift 3
  local log=$out/$name.log bin=$build/tb_$cfg/Vptd_tb_top
  local plus=(+test="$name")
  local seed_name=$name arg
  for arg in "$@"; do
    case "$arg" in +seed_name=*) seed_name=${arg#+seed_name=} ;; esac
  done
  [ "$case_name" != - ] && plus+=(+case="$build/cases/$case_name")
  # A case abandoned by a reset is named like a case
  local given=() abandoned=
  for arg in "$@"; do
    case "$arg" in
      +reset_case=*) abandoned=$build/cases/${arg#+reset_case=}; given+=(+reset_case="$abandoned") ;;
      *) given+=("$arg") ;;
    esac
  done
  set -- ${given[@]+"${given[@]}"}
  if [ ! -x "$bin" ]; then
    echo "FAIL $name: no $cfg build" > "$log"
  elif [ "$case_name" != - ] && [ ! -d "$build/cases/$case_name" ]; then
    echo "FAIL $name: no case directory $build/cases/$case_name" > "$log"
  elif [ -n "$abandoned" ] && [ ! -d "$abandoned" ]; then
    echo "FAIL $name: no case directory $abandoned" > "$log"
  else
    # Random initial state follows the seed name, like the testbench seed
    local seed
    seed=$(($(printf '%s' "$seed_name" | cksum | cut -d' ' -f1) % 2147483646 + 1))
    timeout "${TOP_TIMEOUT:-1800}" "$bin" +verilator+rand+reset+2 +verilator+seed+$seed \
      "${plus[@]}" "$@" > "$log" 2>&1
    local rc=$?
    if [ $rc -eq 0 ] && grep -qx "PASS $name" "$log"; then
      echo "PASS $name" > "$out/$name.result"
      grep '^PERF' "$log" >> "$out/$name.result"
      return
    fi
    # An assertion or a crash ends the run without a FAIL line of its own
    if ! grep -q "^FAIL $name" "$log"; then
      echo "FAIL $name: exit code $rc, $(grep -m1 -E '%Error|%Fatal|Assertion' "$log" || echo 'no message')" >> "$log"
    fi
  fi
  grep -m1 "^FAIL $name" "$log" > "$out/$name.result"
  grep '^PERF' "$log" >> "$out/$name.result"
}

# Run the list, a few at a time
names=()
while read -r name cfg case_name args; do
  case "$name" in '' | '#'*) continue ;; esac
  names+=("$name")
  # shellcheck disable=SC2086
  run_one "$name" "$cfg" "$case_name" $args &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done < "$list"
wait

# Report in list order against the known failures. A listed run counts as
# known only when its failure carries the text of its entry.
pass=0 fail=0 xfail=0 xpass=0
for name in "${names[@]}"; do
  line=$(head -n1 "$out/$name.result" 2>/dev/null || echo "FAIL $name: no result")
  listed=0
  expected=$(scripts/known_fail.sh "$known" "$name") && listed=1
  case "$line" in
    PASS*)
      if [ $listed = 1 ]; then echo "XPASS $name"; xpass=$((xpass + 1));
      else echo "$line"; pass=$((pass + 1)); fi ;;
    *)
      if [ $listed = 1 ] && scripts/known_fail.sh "$known" "$name" "$line" > /dev/null; then
        echo "XFAIL ${line#FAIL }"; xfail=$((xfail + 1))
      elif [ $listed = 1 ]; then
        echo "$line (known failure expects '$expected')"; fail=$((fail + 1))
      else
        echo "$line"; fail=$((fail + 1))
      fi ;;
  esac
  tail -n +2 "$out/$name.result" 2>/dev/null
done
echo "top-level: $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"
[ $fail -eq 0 ]
