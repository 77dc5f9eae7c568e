#!/usr/bin/env bash
# Prove a mutant equivalent
set -euo pipefail
cd "$(dirname "$0")/../.."

if [[ $# -ne 1 ]]; then
  echo "usage: $0 ID" >&2
  exit 1
fi
row=$(awk -F '\t' -v id="$1" '$1 == id' dv/mutants/mutants.tsv)
if [[ -z $row ]]; then
  echo "no row $1 in dv/mutants/mutants.tsv" >&2
  exit 1
fi
IFS=$'\t' read -r id unit class file line old new test waiver <<< "$row"
top=$(basename "$file" .sv)
dir=build/equiv/$id
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"

# Copy the module beside the package, and apply the row to the gate copy
cp rtl/cfl_pkg.sv "$dir/"
cp "$file" "$dir/gold/"
cp "$file" "$dir/gate/"
LINE=$line NEW=$new perl -i -pe 's/^(\s*).*$/$1$ENV{NEW}/ if $. == $ENV{LINE}' "$dir/gate/$top.sv"
if cmp -s "$dir/gold/$top.sv" "$dir/gate/$top.sv"; then
  echo "row $id changes nothing in $file" >&2
  exit 1
fi

# Compare the two by partition, each partition to a bounded depth
cat > "$dir/$id.eqy" <<EQY
[gold]
read_slang -D SYNTHESIS cfl_pkg.sv gold/$top.sv --top $top
prep -top $top

[gate]
read_slang -D SYNTHESIS cfl_pkg.sv gate/$top.sv --top $top
prep -top $top

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
EQY
echo "== prove $id equivalent in $top"
cd "$dir" && eqy -f "$id.eqy"
