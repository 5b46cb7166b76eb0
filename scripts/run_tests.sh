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

  # A listed target is a known failure only with the text of its entry in
  # its first FAIL line
  if scripts/known_fail.sh "$known" "$target" > /dev/null; then
    first=$(grep -m1 '^FAIL' "$logs/$target.log" 2>/dev/null)
    if [ "$result" = PASS ]; then
      result=XPASS
    elif [ -n "$first" ] &&
      scripts/known_fail.sh "$known" "$target" "FAIL $target: ${first#FAIL}" > /dev/null; then
      result=XFAIL
    else
      failed=1
    fi
  elif [ "$result" = FAIL ]; then
    failed=1
  fi
  printf '%-6s %s\n' "$result" "$target" | tee -a "$summary"
  if [ "$result" = FAIL ]; then
    tail -n 30 "$logs/$target.log"
  fi
done
exit $failed
