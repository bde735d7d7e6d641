#!/usr/bin/env bash
set -euo pipefail

# Usage: prove.sh ID
# Proves that the module of row ID behaves the same with and without its fault. Exit 0 only on a proof; a
# failed or undecided proof exits non-zero.
#
# Rows with a miter in dv/mutants/proofs/ID.sv get a sequential proof from reset with SymbiYosys, because a
# changed reset value fails any proof that starts from matched states. The miter names the faulty copy with
# the prefix gt_ in place of ag_. Rows without a miter get eqy's proof by induction over matched signals, with
# the extra sections of dv/mutants/proofs/ID.eqy if there is one.

cd "$(dirname "$0")/../.."
root=$PWD
id=$1
out=${BUILD:-build}/mutants/prove/$id
[[ $out == /* ]] || out=$root/$out

IFS=$'\t' read -r id unit file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
[[ -n ${file:-} ]] || { echo "no row $1"; exit 2; }
module=$(basename "$file" .sv)
miter=$root/dv/mutants/proofs/$id.sv

rm -rf "$out"
mkdir -p "$out/gate"
cp -r rtl "$out/gate/"
python3 dv/mutants/apply.py "$file" "$line" "$old" "$new" "$out/gate/$file" >/dev/null
diff "$root/$file" "$out/gate/$file" || true

# RAM macros stay black boxes, so the proofs cut them
models=("$root"/dv/models/*.sv)
macros=$(printf -- '--blackboxed-module %s ' $(basename -s .sv "${models[@]}"))

# SEQUENTIAL PROOF FROM RESET
if [[ -f $miter ]]; then
  # the faulty copy is renamed throughout, so that both copies load into one design
  cp -r "$out/gate/rtl" "$out/gate/renamed"
  for source in "$out"/gate/renamed/ag_*; do
    sed -i 's/\bag_/gt_/g' "$source"
    mv "$source" "$(dirname "$source")/gt_${source##*/ag_}"
  done
  sed "s#^rtl/#$root/rtl/#; s#^+incdir+rtl#+incdir+$root/rtl#" rtl/ag_top.f >"$out/seq_gold.f"
  sed "s#^rtl/ag_#$out/gate/renamed/gt_#; s#^+incdir+rtl#+incdir+$out/gate/renamed#" rtl/ag_top.f >"$out/seq_gate.f"
  # induction depth from a line "// depth N" of the miter, whose lemmas make a short one enough
  depth=$(sed -n 's#^// depth \([0-9]*\)$#\1#p' "$miter")
  cat >"$out/$id.sby" <<EOF
[options]
mode prove
depth ${depth:-20}

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS $macros --top mutant_proof -f $out/seq_gold.f -f $out/seq_gate.f ${models[*]} $miter
prep -top mutant_proof
cutpoint -blackbox
setundef -undriven -anyseq
EOF
  cd "$out"
  sby -f "$id.sby" >sby.log 2>&1 || { tail -20 sby.log; echo "$id: not proved (log $out/sby.log)"; exit 1; }
  grep -q '^PASS' "$id/status" || { tail -20 sby.log; echo "$id: not proved (log $out/sby.log)"; exit 1; }
  tail -3 sby.log
  echo "$id: $module proved equivalent from reset"
  exit 0
fi

# EQY PROOF
sed "s#^rtl/#$root/rtl/#; s#^+incdir+rtl#+incdir+$root/rtl#" rtl/ag_top.f >"$out/gold.f"
sed "s#^rtl/#$out/gate/rtl/#; s#^+incdir+rtl#+incdir+$out/gate/rtl#" rtl/ag_top.f >"$out/gate.f"
printf '%s\n' "${models[@]}" | tee -a "$out/gold.f" >>"$out/gate.f"

# Every signal is matched by name and each module is proved as one partition, because a partition per bit
# costs a solver start per bit of a wide flit store. With every register matched the partition has no state
# of its own, so an induction of depth 1 is enough and keeps the base case short.
cat >"$out/$id.eqy" <<EOF
[gold]
read_slang -f $out/gold.f --top $module -DSYNTHESIS $macros
prep -top $module
memory_map
opt_clean

[gate]
read_slang -f $out/gate.f --top $module -DSYNTHESIS $macros
prep -top $module
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
EOF
# signals that a row's fault changes on purpose while the module's outputs stay the same
if [[ -f ${miter%.sv}.eqy ]]; then
  cat "${miter%.sv}.eqy" >>"$out/$id.eqy"
fi
cd "$out"
eqy -f "$id.eqy" -d run >eqy.log 2>&1 || { tail -20 eqy.log; echo "$id: not proved (log $out/eqy.log)"; exit 1; }
tail -3 eqy.log
echo "$id: $module proved equivalent"
