#!/usr/bin/env bash
# =============================================================================
# run_soak.sh : soak seeds on one build, one run at a time
# =============================================================================
# Usage: run_soak.sh COUNT FIRST BUILD CONFIG. Seeds are named soak_NNNN from
# FIRST on, or SOAK_PREFIX_NNNN. SOAK_WIDE=1 adds the wide draw and SOAK_FREE=1
# the widest memory freedom.
set -u
count=$1
first=$2
build=$3
cfg=$4
prefix=${SOAK_PREFIX:-soak}
wide=
[ "${SOAK_WIDE:-0}" = 0 ] || wide=1
free=
[ "${SOAK_FREE:-0}" = 0 ] || free=1
bin=$build/tb_$cfg/Vptd_tb_top
out=$build/soak_$cfg
mkdir -p "$out"

if [ ! -x "$bin" ]; then
  echo "FAIL soak: no $cfg build"
  exit 1
fi

pass=0 fail=0
for ((n = first; n < first + count; n++)); do
  name=$(printf '%s_%04d' "$prefix" "$n")
  dir=$out/$name
  log=$out/$name.log
  rm -rf "$dir"

  # Case and plusargs
  if ! ${PYTHON:-python3} -B dv/model/gen_case.py --soak ${wide:+--wide} ${free:+--free} --build "$cfg" "$name" "$dir" \
    > "$log" 2>&1; then
    echo "FAIL $name: case generation, $(tail -n 1 "$log")"
    fail=$((fail + 1))
    continue
  fi
  read -r -a plus < "$dir/plusargs.txt"

  # Run
  seed=$(($(printf '%s' "$name" | cksum | cut -d' ' -f1) % 2147483646 + 1))
  start=$(date +%s)
  timeout "${SOAK_TIMEOUT:-3600}" "$bin" +verilator+rand+reset+2 +verilator+seed+$seed \
    +test="$name" +case="$dir" "${plus[@]}" >> "$log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  jobs=$(awk '$1 ~ /^[0-9]+$/ && NF > 15' "$dir/info.txt" | wc -l)
  cycles=$(grep -v '%' "$log" | grep -o '^\[[0-9]*\]' | tail -n 1 | tr -d '[]')
  if [ $rc -eq 0 ] && grep -qx "PASS $name" "$log"; then
    echo "PASS $name ($jobs jobs, ${cycles:-0} cycles, $took s)"
    pass=$((pass + 1))
  else
    reason=$(grep -m1 -E "^FAIL $name|%Error|%Fatal|Assertion" "$log" || echo "exit code $rc")
    echo "FAIL $name ($jobs jobs, ${cycles:-0} cycles, $took s): ${reason#FAIL $name: }"
    fail=$((fail + 1))
  fi
done
echo "soak $cfg: $pass passed, $fail failed"
[ $fail -eq 0 ]
