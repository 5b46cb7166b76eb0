#!/usr/bin/env bash
# =============================================================================
# run_reset.sh : reset-under-traffic runs of the derm and output testbenches
# =============================================================================
# Usage: run_reset.sh SIM LOG_DIR CASE_DIR LAT_MIN LAT_MAX RUN...
# RUN is name:list:point:beat:cycles, list - for the output testbench and
# cycles 0 for a reset length drawn from the seed. The seed is the run name.
set -u
sim=$1
logs=$2
cases=$3
lat_min=$4
lat_max=$5
shift 5
known=dv/tests/known_fail.txt
status=0

for run in "$@"; do
  IFS=: read -r name list point beat cycles <<< "$run"
  seed=$(( $(printf '%s' "$name" | cksum | cut -d' ' -f1) % 2147483647 + 1 ))
  # +test comes first because the coverage report labels a run by it
  args=(+test=$name +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 +stall=20
        +lat_min=$lat_min +lat_max=$lat_max +reset_at=$point +reset_beat=$beat)
  [ "$cycles" != 0 ] && args+=(+reset_cycles=$cycles)
  [ "$list" != - ] && args+=(+cases=$cases/$list.txt)
  log=$logs/$name.log
  "$sim" "${args[@]}" > "$log" 2>&1
  rc=$?
  summary=$(grep -h '^INFO [a-z]*: reset at' "$log" | sed 's/^INFO [a-z]*: //')

  # A listed run may carry the text of its known error. It then counts as a
  # known failure only while every error it prints has that text and no
  # error went unprinted.
  listed=0
  expected=
  if awk -v n="$name" '$1 == n { found = 1 } END { exit !found }' "$known" 2>/dev/null; then
    listed=1
    expected=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$known")
  fi

  if [ $rc -eq 0 ] && grep -q '^PASS' "$log" && ! grep -q '^ERROR\|^FAIL\|%Error' "$log"; then
    if [ $listed = 1 ]; then
      echo "XPASS $name: $summary"
    else
      echo "PASS $name: $summary"
    fi
    continue
  fi

  printed=$(grep -c '^ERROR' "$log")
  counted=$(sed -n 's/^FAIL [a-z]* \([0-9]*\) errors$/\1/p' "$log" | head -n 1)
  other=$(grep -E '^(ERROR|FAIL)' "$log" | grep -vE '^FAIL [a-z]+ [0-9]+ errors$' |
          { if [ -n "$expected" ]; then grep -vF -- "$expected"; else cat; fi; } | wc -l)
  if [ $listed = 1 ] && { [ -z "$expected" ] ||
       { [ "$printed" -gt 0 ] && [ "$counted" = "$printed" ] && [ "$other" -eq 0 ]; }; }; then
    echo "XFAIL $name: $summary"
    grep -m 3 '^ERROR' "$log" | sed 's/^/  /'
  else
    echo "FAIL $name: $summary"
    tail -n 20 "$log"
    status=1
  fi
done
exit $status
