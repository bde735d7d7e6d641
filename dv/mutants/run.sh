#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
out=${BUILD:-build}/mutants
[[ $out == /* ]] || out=$root/$out

# wall-clock seconds per fault and per simulation, compile jobs per fault, faults at once
limit=${MUTANT_TIMEOUT:-900}
sim_limit=${MUTANT_SIM_TIMEOUT:-300}
build_jobs=${MUTANT_BUILD_JOBS:-2}
jobs=${MUTANT_JOBS:-2}

# The test column is a make target. For test-top:NAME:SEED only that top-level test runs, and it must pass
# without the fault, so the known-failure list is cleared.
make_args() {
  if [[ $1 == test-top:* ]]; then
    printf '%s\n' test-top "TB_TESTS=${1#test-top:}" TB_KNOWN_FAIL=
  else
    printf '%s\n' "$1"
  fi
}

# A FAIL line from the testbench, its cycle watchdog included, is a kill. A failed build, a run stopped by
# a wall-clock limit or a target that stops without a FAIL line is not.
verdict() {
  local status=$1 log=$2
  if ((status == 0)); then
    echo survived
  elif ((status == 124)); then
    echo timeout
  elif grep -E '^FAIL ' "$log" | grep -qv ' exit=124:'; then
    echo killed
  elif grep -q '^FAIL ' "$log"; then
    echo timeout
  else
    echo build-error
  fi
}

# Every copy comes from one snapshot taken at the start, so edits to the tree during a run change nothing.
snapshot=$out/tree.tar
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$1" -xf "$snapshot"
}

run_make() {
  local work=$1 log=$2 jobs=$3 test=$4
  local args
  mapfile -t args < <(make_args "$test")
  timeout -k 30 "$limit" make -C "$work" BUILD=build JOBS="$jobs" TB_GROUPS=0 TB_TIMEOUT="$sim_limit" "${args[@]}" >>"$log" 2>&1
}

# ONE FAULT ON A COPY
if [[ ${1:-} == --one ]]; then
  work=$out/copies/$2
  trap 'rm -rf "$work"' EXIT
  copy_tree "$work"
  IFS=$'\t' read -r id unit file line old new test < <(awk -F'\t' -v id="$2" '$1 == id' "$work/$table")
  log=$out/$id.log
  where=$(python3 "$work"/dv/mutants/apply.py "$work/$file" "$line" "$old" "$new" "$work/$file" 2>"$log")
  status=$?
  place=$file:$line
  case $status in
    0)
      read -r at how count <<<"$where"
      place=$file:$at
      [[ $at == "$line" && $how == exact ]] || place+=" ($how, table line $line, $count found)"
      run_make "$work" "$log" "$build_jobs" "$test"
      result=$(verdict $? "$log")
      ;;
    3) result=line-gone ;;
    4) result=ambiguous ;;
    *) result=apply-error ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$place" "$test" "$result" | tee "$out/$id.result"
  exit 0
fi

# ROWS OF THE UNITS OR IDS GIVEN, ALL ROWS WITHOUT
mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.log
tar -C "$root" --exclude=./build --exclude=./.git -cf "$snapshot" .
rows=$(awk -F'\t' -v units=" $* " 'NR > 1 && (units == "  " || index(units, " " $2 " ") || index(units, " " $1 " ")) { print $1 "\t" $7 }' "$table")
[[ -n $rows ]] || { echo "no rows for: $*"; exit 1; }

# Fault builds share one compiler cache, so each copy recompiles only the C++ files its fault changed.
# The cache lives here, and no build of the product uses it.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_BASEDIR=$out/copies CCACHE_NOHASHDIR=1 CCACHE_MAXSIZE=8G
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  ccache --zero-stats >/dev/null
else
  echo "ccache not found: every fault build compiles from scratch"
fi

# A test that fails without a fault kills nothing. One copy builds each target once and runs every test.
base=$out/copies/base
copy_tree "$base"
broken=""
for test in $(cut -f2 <<<"$rows" | sort -u); do
  run_make "$base" "$out/base.log" "${JOBS:-$build_jobs}" "$test" || broken+=" $test"
done
rm -rf "$base"
if [[ -n $broken ]]; then
  echo "tests failing without a fault:$broken (log $out/base.log)"
  exit 1
fi

cut -f1 <<<"$rows" | xargs -r -P "$jobs" -n 1 "$0" --one
command -v ccache >/dev/null && ccache --show-stats | grep -iE 'hits|misses' | head -3

# A survivor shown to be equivalent is waived in waivers.tsv with its reason, at most two in all. Anything
# but a kill or a waiver fails the target.
(($(grep -vc '^id' "$waivers") <= 2)) || { echo "more than two waivers in $waivers"; exit 1; }
cat "$out"/*.result | awk -F'\t' -v waivers="$waivers" '
  BEGIN { while ((getline line < waivers) > 0) { split(line, f, "\t"); waived[f[1]] = 1 } }
  $5 == "survived" && ($1 in waived) { $5 = "waived"; print $1 " survived, waived as equivalent" }
  $5 != "killed" && $5 != "waived" { bad++; if ($5 != "survived") print $1 " " $3 ": " $5 }
  { count[$5]++ }
  END {
    printf "%d killed, %d survived, %d waived, %d build-error, %d timeout, %d line-gone, %d ambiguous\n",
      count["killed"], count["survived"], count["waived"], count["build-error"], count["timeout"],
      count["line-gone"], count["ambiguous"]
    exit bad > 0
  }'
