#!/usr/bin/env bash
# =============================================================================
# run_enc_sweep.sh : encode stream rate over buffer placements
# =============================================================================
# Usage: run_enc_sweep.sh SEEDS BUILD. Every enc_place_* case runs once per
# placement seed (placement_01 onwards) and the rate range of each is printed.
set -u
seeds=$1
build=$2
python=${PYTHON:-python3}
out=$build/enc_sweep
case_root=$build/cases/enc_sweep
sizes=(enc_place_k128 enc_place_k96 enc_place_k104 enc_place_k504)
timing="+perf +perf_from_record=4 +perf_min_rate=16 +axi_rd_lat=200 +axi_wr_lat=200"
timing+=" +axi_ready_pct=100 +axi_gap_pct=0 +axi_reorder=0"
rm -rf "$out" "$case_root"
mkdir -p "$out" "$case_root"

# Cases and run list
list=$out/list.txt
: > "$list"
for size in "${sizes[@]}"; do
  for n in $(seq -f '%02g' 1 "$seeds"); do
    name=${size}_placement_$n
    if ! "$python" -B dv/model/gen_case.py --seed "placement_$n" "dv/tests/cases/$size.json" \
      "$case_root/$name" > "$out/$name.gen.log" 2>&1; then
      echo "FAIL $name: case not written"
      cat "$out/$name.gen.log"
      exit 1
    fi
    echo "$name default enc_sweep/$name $timing" >> "$list"
  done
done

# Runs
TOP_OUT=$out/top TOP_JOBS=${TOP_JOBS:-2} dv/tb/run_top.sh "$list" "$build" > "$out/runs.txt"
status=$?
grep -v '^PERF' "$out/runs.txt" | grep -v '^PASS'

# Rate range of each size
printf '%-16s %5s %8s %8s %6s\n' case runs min max below
for size in "${sizes[@]}"; do
  grep -h "^PERF ${size}_placement_" "$out"/top/"${size}"_placement_*.result 2> /dev/null |
    sed 's/.*bits_per_cycle=//' |
    awk -v size="$size" -v seeds="$seeds" '
      { rate = $1 + 0; runs++; below += rate < 16
        if (runs == 1 || rate < low) low = rate
        if (runs == 1 || rate > high) high = rate }
      END { printf "%-16s %5d %8.3f %8.3f %6d\n", size, runs, low, high, below
            exit (runs != seeds || below != 0) }' || status=1
done
[ $status -eq 0 ] && echo "enc-sweep: every placement at 16 bits per cycle or more"
exit $status
