#!/usr/bin/env bash
# =============================================================================
# format_check.sh : Verible formatting check of the RTL
# =============================================================================
# Usage: format_check.sh FLAGFILE FILE...
set -u
formatter=${FORMATTER:-verible-verilog-format}
flags=$1
shift

command -v "$formatter" > /dev/null || { echo "FAIL: $formatter not found"; exit 1; }
[ -r "$flags" ] || { echo "FAIL: $flags not found"; exit 1; }
[ $# -gt 0 ] || { echo "FAIL: no files to check"; exit 1; }

scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT

# Each file is formatted and compared rather than passed to --verify, which
# reports success on a file that does not parse. With failsafe off, a parse
# or formatter error gives a non-zero status.
failed=0
for file in "$@"; do
  if ! "$formatter" --flagfile="$flags" --failsafe_success=false "$file" \
    > "$scratch/formatted.sv" 2> "$scratch/error.log"; then
    echo "FAIL: $file could not be formatted"
    cat "$scratch/error.log"
    failed=$((failed + 1))
  elif ! diff -u --label "$file" --label "$file (formatted)" "$file" "$scratch/formatted.sv"; then
    failed=$((failed + 1))
  fi
done

if [ "$failed" -gt 0 ]; then
  echo "FAIL format: $failed of $# files fail $formatter --flagfile=$flags"
  exit 1
fi
echo "PASS format: $# files"
