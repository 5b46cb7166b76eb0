#!/usr/bin/env bash
# =============================================================================
# format_check.sh : Verible formatting check of SystemVerilog sources
# =============================================================================
# Usage: format_check.sh FLAGFILE FILE...
set -u
formatter=${FORMATTER:-verible-verilog-format}
flags=$1
shift
here=$(dirname "$0")

command -v "$formatter" > /dev/null || { echo "FAIL: $formatter not found"; exit 1; }
command -v python3 > /dev/null || { echo "FAIL: python3 not found"; exit 1; }
[ -r "$flags" ] || { echo "FAIL: $flags not found"; exit 1; }
[ $# -gt 0 ] || { echo "FAIL: no files to check"; exit 1; }
limit=$(sed -n 's/^--column_limit=\([0-9][0-9]*\)$/\1/p' "$flags")
[ -n "$limit" ] || { echo "FAIL: $flags sets no --column_limit"; exit 1; }

# Settings of the unlimited-width pass
unlimited=(--column_limit=100000)
for group in assignment_statement case_items class_member_variable distribution_items \
  enum_assignment_statement formal_parameters module_net_variable named_parameter \
  named_port port_declarations struct_union_members; do
  unlimited+=("--${group}_alignment=flush-left")
done

scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT

# Each file is formatted and compared rather than passed to --verify, which
# reports success on a file that does not parse. With failsafe off, a parse
# or formatter error gives a non-zero status.
#
# A statement too long for one line is left exactly as written, because
# --try_wrap_long_lines is off. The second pass formats the file with no
# column limit and no alignment, so such a statement comes out on one line
# with Verible's own spacing, and format_spacing.py holds the written
# statement to that spacing and every line to the column limit.
failed=0
for file in "$@"; do
  if ! "$formatter" --flagfile="$flags" --failsafe_success=false "$file" \
    > "$scratch/formatted.sv" 2> "$scratch/error.log"; then
    echo "FAIL: $file could not be formatted"
    cat "$scratch/error.log"
    failed=$((failed + 1))
  elif ! diff -u --label "$file" --label "$file (formatted)" "$file" "$scratch/formatted.sv"; then
    failed=$((failed + 1))
  elif ! "$formatter" --flagfile="$flags" "${unlimited[@]}" --failsafe_success=false "$file" \
    > "$scratch/unlimited.sv" 2> "$scratch/error.log"; then
    echo "FAIL: $file could not be formatted without a column limit"
    cat "$scratch/error.log"
    failed=$((failed + 1))
  elif ! python3 "$here/format_spacing.py" "$limit" "$file" "$scratch/unlimited.sv"; then
    failed=$((failed + 1))
  fi
done

if [ "$failed" -gt 0 ]; then
  echo "FAIL format: $failed of $# files fail $formatter --flagfile=$flags"
  exit 1
fi
echo "PASS format: $# files"
