#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run make test targets in parallel, honour known failures
# =============================================================================
# Usage: run_tests.sh SUMMARY PARALLEL TARGET...
set -u
summary=$1
parallel=$2
shift 2
known=dv/tests/known_fail.txt
logs=${summary%.txt}
mkdir -p "$logs"

printf '%s\n' "$@" | xargs -P "$parallel" -I{} sh -c \
  'if make --no-print-directory {} > "$0/{}.log" 2>&1; then echo PASS > "$0/{}.result"; else echo FAIL > "$0/{}.result"; fi' "$logs"

: > "$summary"
failed=0
for target in "$@"; do
  result=$(cat "$logs/$target.result" 2>/dev/null || echo FAIL)
  if grep -qx "$target" "$known" 2>/dev/null; then
    [ "$result" = PASS ] && result=XPASS || result=XFAIL
  elif [ "$result" = FAIL ]; then
    failed=1
  fi
  printf '%-6s %s\n' "$result" "$target" | tee -a "$summary"
  if [ "$result" = FAIL ]; then
    tail -n 30 "$logs/$target.log"
  fi
done
exit $failed
