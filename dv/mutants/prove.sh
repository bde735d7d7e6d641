#!/usr/bin/env bash
set -euo pipefail

# Usage: prove.sh ID
# Proves with eqy that the module of row ID is equivalent with and without its fault. Exit 0 only on a
# proof; a failed or undecided proof exits non-zero.

cd "$(dirname "$0")/../.."
root=$PWD
id=$1
out=${BUILD:-build}/mutants/prove/$id
[[ $out == /* ]] || out=$root/$out

IFS=$'\t' read -r id unit file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
[[ -n ${file:-} ]] || { echo "no row $1"; exit 2; }
module=$(basename "$file" .sv)

rm -rf "$out"
mkdir -p "$out/gate"
cp -r rtl "$out/gate/"
python3 dv/mutants/apply.py "$file" "$line" "$old" "$new" "$out/gate/$file" >/dev/null
sed "s#^rtl/#$root/rtl/#; s#^+incdir+rtl#+incdir+$root/rtl#" rtl/ag_top.f >"$out/gold.f"
sed "s#^rtl/#$out/gate/rtl/#; s#^+incdir+rtl#+incdir+$out/gate/rtl#" rtl/ag_top.f >"$out/gate.f"
diff "$root/$file" "$out/gate/$file" || true

# every signal matched by name, then proved per fragment by induction
cat >"$out/$id.eqy" <<EOF
[gold]
read_slang -f $out/gold.f --top $module -DSYNTHESIS
prep -top $module
memory_map
opt_clean

[gate]
read_slang -f $out/gate.f --top $module -DSYNTHESIS
prep -top $module
memory_map
opt_clean

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
EOF
cd "$out"
eqy -f "$id.eqy" -d run >eqy.log 2>&1 || { tail -20 eqy.log; echo "$id: not proved (log $out/eqy.log)"; exit 1; }
tail -3 eqy.log
echo "$id: $module proved equivalent"
