#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
out=${BUILD:-build}/mutants
[[ $out == /* ]] || out=$root/$out

# The make targets mutants and mutants-ci schedule the rows and call this script per row and for the summary.
# Given units or ids, it runs their rows through make.
if [[ ${1:-} != --one && ${1:-} != --summary ]]; then
  exec make -C "$root" BUILD="${BUILD:-build}" MUTANT_SELECT="$*" mutants
fi

# wall-clock seconds per fault and per simulation, Verilator jobs per fault
limit=${MUTANT_TIMEOUT:-900}
sim_limit=${MUTANT_SIM_TIMEOUT:-300}
build_jobs=${MUTANT_BUILD_JOBS:-2}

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

# Every copy comes from the snapshot the make target takes first, so edits to the tree during a run change
# nothing.
snapshot=$out/tree.tar
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$1" -xf "$snapshot"
}

# The copy's make joins the job server of the make that started this script and uses the compiler cache of
# the fault-free build. Variables given to the outer make are dropped, so they cannot reach the copy.
run_make() {
  local work=$1 log=$2 test=$3
  local args flags=${MAKEFLAGS:-}
  mapfile -t args < <(make_args "$test")
  MAKEFLAGS=${flags%% -- *} timeout -k 30 "$limit" make -C "$work" BUILD=build JOBS="$build_jobs" TB_GROUPS=0 \
    TB_TIMEOUT="$sim_limit" ${CCACHE_DIR:+"CCACHE_DIR=$CCACHE_DIR"} "${args[@]}" >>"$log" 2>&1
}

# ONE FAULT ON A COPY
# The arguments after the id are the fault-free result files of the row's tests. A row whose tests fail
# without the fault kills nothing, so it is not run.
if [[ $1 == --one ]]; then
  id=$2
  shift 2
  start=$(date +%s)
  log=$out/$id.log
  IFS=$'\t' read -r id unit file line old new test < <(tar -xOf "$snapshot" "./$table" | awk -F'\t' -v id="$id" '$1 == id')
  place=$file:$line
  failing=""
  for base in "$@"; do
    [[ $(head -1 "$base" 2>/dev/null) == PASS* ]] || failing+=" $(basename "$base" .result)"
  done
  if [[ $test == prove ]]; then
    # An equivalence proof in place of a test. prove.sh applies the fault to its own copy and exits 0 only
    # on a proof.
    work=$out/copies/$id
    trap 'rm -rf "$work"' EXIT
    copy_tree "$work"
    (cd "$work" && BUILD=build timeout -k 30 "$limit" bash dv/mutants/prove.sh "$id") >"$log" 2>&1
    status=$?
    if ((status == 0)); then
      result=proved
    elif ((status == 124)); then
      result=timeout
    else
      result=not-proved
    fi
  elif (($# == 0)); then
    echo "no fault-free results known for target $test" >"$log"
    result=base-unknown
  elif [[ -n $failing ]]; then
    echo "tests failing without a fault:$failing" >"$log"
    result=base-failed
  else
    work=$out/copies/$id
    trap 'rm -rf "$work"' EXIT
    copy_tree "$work"
    where=$(python3 "$work"/dv/mutants/apply.py "$work/$file" "$line" "$old" "$new" "$work/$file" 2>"$log")
    status=$?
    case $status in
      0)
        read -r at how count <<<"$where"
        place=$file:$at
        [[ $at == "$line" && $how == exact ]] || place+=" ($how, table line $line, $count found)"
        run_make "$work" "$log" "$test"
        result=$(verdict $? "$log")
        ;;
      3) result=line-gone ;;
      4) result=ambiguous ;;
      *) result=apply-error ;;
    esac
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$place" "$test" "$result" | tee "$out/$id.result"
  printf '%s\t%d\n' "$id" $(($(date +%s) - start)) >"$out/$id.time"
  exit 0
fi

# SUMMARY OF THE ROWS GIVEN
shift
(($# > 0)) || { echo "no planted-fault rows chosen"; exit 1; }
if command -v ccache >/dev/null; then
  ccache --show-stats | grep -iE 'hits|misses' | head -3
else
  echo "ccache not found: every fault build compiled from scratch"
fi

# A survivor shown to be equivalent is waived in waivers.tsv with its reason, at most two in all. Anything
# but a kill, a proof or a waiver fails the target.
(($(grep -vc '^id' "$waivers") <= 2)) || { echo "more than two waivers in $waivers"; exit 1; }
for id in "$@"; do
  cat "$out/$id.result" 2>/dev/null || printf '%s\t\t\t\tno-result\n' "$id"
done | awk -F'\t' -v waivers="$waivers" '
  BEGIN { while ((getline line < waivers) > 0) { split(line, f, "\t"); waived[f[1]] = 1 } }
  $5 == "survived" && ($1 in waived) { $5 = "waived"; print $1 " survived, waived as equivalent" }
  $5 != "killed" && $5 != "proved" && $5 != "waived" { bad++; if ($5 != "survived") print $1 " " $3 ": " $5 }
  { count[$5]++ }
  END {
    printf "%d killed, %d proved, %d survived, %d waived, %d build-error, %d timeout, %d line-gone, %d ambiguous, %d base-failed\n",
      count["killed"], count["proved"], count["survived"], count["waived"], count["build-error"], count["timeout"],
      count["line-gone"], count["ambiguous"], count["base-failed"]
    exit bad > 0
  }'
