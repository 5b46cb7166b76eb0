#!/usr/bin/env bash
# =============================================================================
# run_enc_sweep.sh : encode stream rate over buffer placements
# =============================================================================
# Usage: run_enc_sweep.sh SEEDS BUILD. Every enc_place_* case runs once per
# placement seed (placement_01 onwards). The rate range of each is printed
# with the range of its record-write statistics.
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

# Rate range of each size, with its slowest placement
printf '%-16s %5s %8s %8s %6s  %s\n' case runs min max below slowest
for size in "${sizes[@]}"; do
  grep -h "^PERF ${size}_placement_" "$out"/top/"${size}"_placement_*.result 2> /dev/null |
    sed 's/.*PERF [^ ]*_\(placement_[0-9]*\) .*bits_per_cycle=/\1 /' |
    awk -v size="$size" -v seeds="$seeds" '
      { rate = $2 + 0; runs++; below += rate < 16
        if (runs == 1 || rate < low) { low = rate; slowest = $1 }
        if (runs == 1 || rate > high) high = rate }
      END { printf "%-16s %5d %8.3f %8.3f %6d  %s\n", size, runs, low, high, below, slowest
            exit (runs != seeds || below != 0) }' || status=1
done

# Record writes of each size, least to most over the placements: record
# bursts, single-record bursts, records per burst, and record and all write
# bursts outstanding over the window of the rate
echo
printf '%-16s %9s %9s %11s %11s %9s %11s %9s\n' case bursts single per_burst rec_mean \
  rec_max wr_mean wr_max
for size in "${sizes[@]}"; do
  grep -h "^PERF_WR ${size}_placement_" "$out"/top/"${size}"_placement_*.result 2> /dev/null |
    awk -v size="$size" '
      function range(key, form) {
        return sprintf(form "-" form, low[key], high[key])
      }
      { for (n = 3; n <= NF; n++) {
          split($n, pair, "="); key = pair[1]; value = pair[2] + 0
          if (!(key in low) || value < low[key]) low[key] = value
          if (!(key in high) || value > high[key]) high[key] = value
        }
        runs++ }
      END { if (runs == 0) { printf "%-16s no statistics\n", size; exit 1 }
            printf "%-16s %9s %9s %11s %11s %9s %11s %9s\n", size,
              range("record_bursts", "%d"), range("single_record", "%d"),
              range("records_mean", "%.2f"), range("record_outstanding_mean", "%.2f"),
              range("record_outstanding_max", "%d"), range("outstanding_mean", "%.2f"),
              range("outstanding_max", "%d") }' || status=1
done
[ $status -eq 0 ] && echo "enc-sweep: every placement at 16 bits per cycle or more"
exit $status
