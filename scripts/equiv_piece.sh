#!/usr/bin/env bash
# =============================================================================
# equiv_piece.sh : layout piece of an earlier tree against a release tree
# =============================================================================
# Usage: equiv_piece.sh PIECE TREE [RELEASE]   (RELEASE defaults to HEAD)
#
# Both trees are exported from git, so uncommitted edits are not seen. Exit
# status 0 means no synthesizable change or a closed proof, and anything else
# (a build error, a time-out, an unproven signal, a mismatch after reset) is a
# failure. The last line of the output, also kept in summary.txt of the build
# folder, gives the result of the piece.
set -euo pipefail
piece=$1
tree=$2
ref=${3:-HEAD}
cd "$(git rev-parse --show-toplevel)"
ref=$(git rev-parse "$ref^{commit}")
build=$(realpath -m "${BUILD:-build}/equiv/$piece")
yosys=${YOSYS:-yosys}
timeout_s=${EQUIV_TIMEOUT:-3600}
export EQUIV_SEQ=${EQUIV_SEQ:-2}
export EQUIV_INDUCT_ARGS=${EQUIV_INDUCT_ARGS:-}
export EQUIV_RESET=${EQUIV_RESET:-rst_n}
export EQUIV_RESET_CYCLES=${EQUIV_RESET_CYCLES:-1}
export EQUIV_RESET_DEPTH=${EQUIV_RESET_DEPTH:-4}

# The check from reset must reach past the induction window
if [ "$EQUIV_RESET_DEPTH" -le "$EQUIV_SEQ" ]; then
  echo "equiv: EQUIV_RESET_DEPTH must exceed EQUIV_SEQ"
  exit 2
fi

rm -rf "$build"
mkdir -p "$build/gold" "$build/gate"
git archive "$tree" rtl syn | tar -x -C "$build/gold"
git archive "$ref" rtl syn | tar -x -C "$build/gate"

# =============================================================================
# Flow settings of each side
# =============================================================================
# Read from the side's own config.mk, as the flow would see them. Without
# FLOW_HOME no macro library is read, and a piece with macros fails to build.
platform=${FLOW_HOME:+$FLOW_HOME/platforms/asap7}
flow_var() {
  make -s --no-print-directory -f "$1/syn/config.mk" -f - DESIGN_NAME="$piece" \
    PLATFORM_DIR="${platform:-/nonexistent}" print <<< "print: ; @echo \$($2)"
}

# The environment config.mk gives the flow for the piece, with the tree's own
# folder taken out. The file list is left out, because the elaborated files
# are compared.
flow_settings() {
  env -i PATH="$PATH" make -s --no-print-directory -f "$1/syn/config.mk" -f - \
    DESIGN_NAME="$piece" PLATFORM_DIR="${platform:-/nonexistent}" print <<< 'print: ; @env' |
    grep -vE '^(VERILOG_FILES|PWD|OLDPWD)=' | sed "s|$1|TREE|g" | sort
}

for side in gold gate; do
  dir=$build/$side
  flow_settings "$dir" > "$dir.flow"
  flow_var "$dir" VERILOG_FILES > "$dir.files"
  flow_var "$dir" VERILOG_DEFINES > "$dir.defines"
  flow_var "$dir" PTD_CUT > "$dir.cut"
  flow_var "$dir" SYNTH_CANONICALIZE_TCL > "$dir.cut_tcl"
  if [ -n "$platform" ]; then
    flow_var "$dir" ADDITIONAL_LIBS > "$dir.libs"
  else
    : > "$dir.libs"
  fi

  echo "equiv: reading $piece of $side ($([ $side = gold ] && echo "$tree" || echo "$ref"))"
  DESIGN_NAME=$piece EQUIV_OUTPUT=$dir EQUIV_FILES="$(cat "$dir.files")" \
    EQUIV_DEFINES="$(cat "$dir.defines")" EQUIV_LIBS="$(cat "$dir.libs")" \
    PTD_CUT="$(cat "$dir.cut")" EQUIV_CUT_TCL="$(cat "$dir.cut_tcl")" \
    timeout "$timeout_s" "$yosys" -m slang -q -l "$dir.read.log" -c syn/equiv_read.tcl > /dev/null
done

# =============================================================================
# Files of the piece
# =============================================================================
# Every file that holds an elaborated module, with the packages and
# interfaces those files name, on either side, and the cut script where there
# is a cut
source_files() {
  grep -o 'src "[^"|:]*' "$build/$1.full.il" | sed -E "s@^src \"(.*/)?$1/@@" | sort -u
}
named_files() {
  local dir=$build/$1 listed=$2 name
  for name in $(cat "${@:3}" | grep -oE '\b[a-z_0-9]+_(pkg|if)\b' | sort -u); do
    grep -lE "^(package|interface) $name\b" "$dir"/rtl/*.sv | sed "s|^$dir/||" || true
  done | sort -u | comm -23 - "$listed"
}
for side in gold gate; do
  source_files $side > "$build/$side.list"
  while true; do
    extra=$(named_files $side "$build/$side.list" $(sed "s|^|$build/$side/|" "$build/$side.list"))
    [ -z "$extra" ] && break
    sort -u "$build/$side.list" - <<< "$extra" > "$build/$side.list.new"
    mv "$build/$side.list.new" "$build/$side.list"
  done
  if grep -q '[^[:space:]]' "$build/$side.cut"; then
    echo syn/cut.tcl >> "$build/$side.list"
  fi
done
sort -u "$build/gold.list" "$build/gate.list" > "$build/files.txt"

# Verible tokens without their offsets, so comments and layout drop out. A
# file Verible cannot read counts as changed.
tokens() {
  verible-verilog-syntax --printtokens "$1" > "$2.raw" 2> /dev/null &&
    sed -n 's/^(\(#[^ ]*\) @[0-9]*-[0-9]*: \(.*\))$/\1 \2/p' "$2.raw" > "$2" &&
    [ -s "$2" ]
}
changed=0
for name in cut defines flow; do
  if ! cmp -s "$build/gold.$name" "$build/gate.$name"; then
    echo "equiv: the $name setting of $piece differs"
    changed=1
  fi
done
printf '%-36s %s\n' file "change since $tree" > "$build/changes.txt"
while read -r file; do
  old=$build/gold/$file
  new=$build/gate/$file
  if cmp -s "$old" "$new"; then
    change=none
  elif [[ $file == *.sv ]] && [ -f "$old" ] && [ -f "$new" ] &&
    tokens "$old" "$build/old.tokens" && tokens "$new" "$build/new.tokens" &&
    cmp -s "$build/old.tokens" "$build/new.tokens"; then
    change="comments and layout only"
  else
    change=real
    changed=1
  fi
  printf '%-36s %s\n' "$file" "$change" >> "$build/changes.txt"
done < "$build/files.txt"
cat "$build/changes.txt"

# EQUIV_PROVE=always proves a piece without change as well, and never stops
# after the list
case "${EQUIV_PROVE:-auto}:$changed" in
  never:* | auto:0)
    result="$([ $changed = 0 ] && echo "no change" || echo "changed, not proven")"
    echo "equiv: $piece $tree $ref $result" | tee "$build/summary.txt"
    kept=syn/signoff/$piece
    if [ $changed = 0 ] && [ "$(cat "$kept/tree.txt" 2> /dev/null)" = "$tree" ]; then
      echo "equiv: $piece $tree $(git rev-parse "$ref^{commit}") PASS (no change in the" \
        "elaborated files, cut, defines or flow settings)" > "$kept/equiv.txt"
      echo "equiv: kept in $kept/equiv.txt"
    fi
    exit 0
    ;;
esac

# =============================================================================
# Proof
# =============================================================================
# The induction of equiv_induct shows that the two sides cannot diverge once
# every matched signal has agreed for EQUIV_SEQ cycles. The bounded check from
# reset gives the first cycles after reset, so together they cover every
# cycle after the first reset cycle. Both run, and each must pass.
echo "equiv: proving $piece of $ref against $tree"
run_step() {
  local step=$1 script=$2 status=0
  shift 2
  /usr/bin/time -f "%e %M" -o "$build/$step.time" \
    timeout "$timeout_s" env "$@" "$yosys" -q -l "$build/$step.log" -c "$script" \
    > /dev/null 2>&1 || status=$?
  local seconds=0 peak_kb=0
  read -r seconds peak_kb < <(tail -1 "$build/$step.time") || true
  printf -v "${step}_figures" '%s s, %s MB' "${seconds%.*}" $((peak_kb / 1024))
  return $status
}

induct=PASS
run_step induct syn/equiv_prove.tcl DESIGN_NAME="$piece" EQUIV_GOLD="$build/gold.il" \
  EQUIV_GATE="$build/gate.il" || induct=FAIL
cells=$(grep -oE 'Found [0-9]+ \$equiv' "$build/induct.log" | head -1 | grep -oE '[0-9]+' || echo 0)
grep -E 'Found [0-9]+ \$equiv|Of those cells|unproven|Proved [0-9]+' "$build/induct.log" | tail -6 || true
echo "equiv: induction $induct, $cells \$equiv cells, $induct_figures (log $build/induct.log)"

reset=PASS
run_step reset syn/equiv_reset.tcl DESIGN_NAME="$piece" EQUIV_GOLD="$build/gold.il" \
  EQUIV_GATE="$build/gate.il" || reset=FAIL
grep -E 'SAT (proof finished|temporal)|failed|SUCCESS|ERROR' "$build/reset.log" | tail -4 || true
echo "equiv: reset $reset, $EQUIV_RESET low for $EQUIV_RESET_CYCLES cycle(s), cycles 2 to" \
  "$EQUIV_RESET_DEPTH compared, $reset_figures (log $build/reset.log)"

result=PASS
[ $induct = PASS ] && [ $reset = PASS ] || result=FAIL
figures="(induction $induct, $cells cells, $induct_figures; reset $reset, depth $EQUIV_RESET_DEPTH, $reset_figures)"
echo "equiv: $piece $tree $ref $result $figures" | tee "$build/summary.txt"

# Proof kept with the layout of that tree, where the layout table reads it
kept=syn/signoff/$piece
if [ $result = PASS ] && [ "$(cat "$kept/tree.txt" 2> /dev/null)" = "$tree" ]; then
  echo "equiv: $piece $tree $(git rev-parse "$ref^{commit}") PASS $figures" > "$kept/equiv.txt"
  echo "equiv: kept in $kept/equiv.txt"
fi
[ $result = PASS ]
