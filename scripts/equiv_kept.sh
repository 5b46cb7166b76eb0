#!/usr/bin/env bash
# =============================================================================
# equiv_kept.sh : every kept layout against a release tree
# =============================================================================
# Usage: equiv_kept.sh [RELEASE]   (RELEASE defaults to HEAD)
#
# The kept layouts are those of syn/signoff/ in the release tree, each against
# the tree named in its tree.txt. Each piece runs scripts/equiv_piece.sh, and
# the table at the end gives one line per piece. Exit status 0 means every
# piece passed.
set -uo pipefail
release=${1:-HEAD}
cd "$(git rev-parse --show-toplevel)"
build=$(realpath -m "${BUILD:-build}")
mkdir -p "$build/equiv"
table=$build/equiv/kept.txt

pieces=$(git ls-tree --name-only "$release:syn/signoff" |
  while read -r piece; do
    git cat-file -e "$release:syn/signoff/$piece/5_route_drc.rpt" 2> /dev/null && echo "$piece"
  done)
[ -n "$pieces" ] || { echo "equiv_kept: no kept layout in $release"; exit 1; }

status=0
: > "$table.new"
for piece in $pieces; do
  tree=$(git show "$release:syn/signoff/$piece/tree.txt" | tr -d '[:space:]')
  echo "=== $piece against $tree"
  rm -f "$build/equiv/$piece/summary.txt"
  scripts/equiv_piece.sh "$piece" "$tree" "$release" || status=1
  if [ -s "$build/equiv/$piece/summary.txt" ]; then
    cat "$build/equiv/$piece/summary.txt" >> "$table.new"
  else
    echo "equiv: $piece $tree $release FAIL (no result)" >> "$table.new"
    status=1
  fi
done
mv "$table.new" "$table"

echo "=== kept layouts against $release ($(git rev-parse --short "$release"))"
sed 's/^equiv: //' "$table"
exit $status
