#!/usr/bin/env bash
# =============================================================================
# known_fail.sh : expected failure of a listed run
# =============================================================================
# Usage: known_fail.sh LIST NAME [FAIL_LINE]
#
# Exit status 1 means NAME is not listed. For a listed name the expected text
# is printed, and with FAIL_LINE the status is 0 when that line carries the
# text and 2 when it does not. An entry without a text is never matched.
set -u
list=$1
name=$2

expected=
listed=0
if [ -r "$list" ]; then
  while read -r first rest; do
    case "$first" in '' | '#'*) continue ;; esac
    if [ "$first" = "$name" ]; then
      listed=1
      expected=$rest
      break
    fi
  done < "$list"
fi
[ $listed = 1 ] || exit 1
printf '%s\n' "$expected"
[ $# -ge 3 ] || exit 0

# The text must lie in the reason, after the name and before the cycle
line=$3
reason=${line#FAIL "$name": }
[ "$reason" != "$line" ] || exit 2
[ -n "$expected" ] || exit 2
case "$reason" in *"$expected"*) exit 0 ;; *) exit 2 ;; esac
