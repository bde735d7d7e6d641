#!/usr/bin/env bash
set -uo pipefail

# Usage: run.sh NAME OUT
# Runs dv/formal/NAME.sby in OUT/NAME and writes OUT/NAME.result, whose first line is PASS or FAIL, and
# OUT/NAME.time. Only a PASS status counts. An undecided proof, a time-out, an error and a missing status file
# all fail, and so does a proof file without its own time limit.

cd "$(dirname "$0")/../.."
name=$1
out=$2
[[ $out == /* ]] || out=$PWD/$out
sby_file=dv/formal/$name.sby
work=$out/$name
result=$out/$name.result
mkdir -p "$out"
rm -rf "$work"
start=$(date +%s%N)

# The limit of the proof file is enforced by sby. The outer limit only catches a hung sby.
limit=$(sed -n 's/^timeout[[:space:]]\+\([0-9]\+\)[[:space:]]*$/\1/p' "$sby_file" | head -1)
if [[ -z $limit ]]; then
  status="no time limit in $sby_file"
else
  timeout -k 10 $((limit + 120)) sby -f -d "$work" "$sby_file" >"$out/$name.log" 2>&1
  code=$?
  if [[ -f $work/status ]]; then
    status=$(head -1 "$work/status")
  else
    status="no status file, sby exit $code"
  fi
fi

seconds=$((($(date +%s%N) - start) / 1000000000))
if [[ $status == PASS* ]]; then
  echo "PASS formal $name ${seconds}s" >"$result"
else
  {
    echo "FAIL formal $name ${seconds}s: $status"
    grep -m 5 -E 'ERROR|failed assertion|summary: engine' "$out/$name.log" 2>/dev/null | sed 's/^/    /'
  } >"$result"
fi
printf 'formal:%s\t%d\n' "$name" "$seconds" >"$out/$name.time"
cat "$result"
[[ $status == PASS* ]]
