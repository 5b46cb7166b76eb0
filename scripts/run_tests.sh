#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run make test targets, honour the known-failure list
# =============================================================================
set -u
summary=$1
shift
known=dv/tests/known_fail.txt
: > "$summary"
failed=0
for target in "$@"; do
  if make --no-print-directory "$target" > "${summary%.txt}_$target.log" 2>&1; then
    result=PASS
  else
    result=FAIL
  fi
  if grep -qx "$target" "$known" 2>/dev/null; then
    [ "$result" = PASS ] && result=XPASS || result=XFAIL
  elif [ "$result" = FAIL ]; then
    failed=1
  fi
  printf '%-6s %s\n' "$result" "$target" | tee -a "$summary"
  if [ "$result" = FAIL ]; then
    tail -n 30 "${summary%.txt}_$target.log"
  fi
done
exit $failed
