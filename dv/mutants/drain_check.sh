#!/usr/bin/env bash
set -uo pipefail

# Plants a late launch of flagged stream beats in a copy of the tree and runs one top-level test on the copy.
# Passes only when the test passed on the fault-free tree and fails on the copy with the transmit drain
# assertion of ag_det_bound as its first error.

cd "$(dirname "$0")/../.."
root=$PWD
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
out=$build/drain_check
test=${DRAIN_TEST:-det_min_x16:411}
limit=${DRAIN_TIMEOUT:-1800}

# FAULT
# New payload flits wait while a marker is announced, so a flagged beat in such a flit leaves a flit time late.
file=rtl/ag_flit_send.sv
line=203
old='  assign payload_go  = !replay_go && !ctrl_go && link_up_i && tx_new_ok_i &&'
new='  assign payload_go  = !replay_go && !ctrl_go && link_up_i && tx_new_ok_i && !tx_marker_notice_i &&'
assertion=FlaggedLaunchInBound

base=$build/tb/${test/:/.}.result
if [[ $(head -1 "$base" 2>/dev/null) != PASS* ]]; then
  echo "FAIL drain_check: $test has no passing fault-free result in $base"
  exit 1
fi

work=$out/copy
rm -rf "$work"
mkdir -p "$work"
tar -C "$root" --exclude=./build --exclude=./.git --exclude="./${BUILD:-build}" -cf - . | tar -C "$work" -xf -
where=$(python3 dv/mutants/apply.py "$work/$file" "$line" "$old" "$new" "$work/$file")
status=$?
if ((status != 0)); then
  echo "FAIL drain_check: fault not applied to $file (apply.py exit $status)"
  exit 1
fi
echo "fault at $file, line and match: $where"

log=$out/run.log
flags=${MAKEFLAGS:-}
MAKEFLAGS=${flags%% -- *} timeout -k 30 "$limit" make -C "$work" BUILD=build JOBS="${JOBS:-2}" TB_GROUPS=0 \
  test-top TB_TESTS="$test" TB_KNOWN_FAIL= >"$log" 2>&1
status=$?
result=$work/build/tb/${test/:/.}.result
first=$(grep -m 1 -E '%Error|^ERROR' "$work/build/tb/${test/:/.}.log" 2>/dev/null)

# A build failure or a wall-clock stop is no detection, and neither is a failure found first by another check.
if ((status == 124)); then
  echo "FAIL drain_check: $test on the faulty copy stopped by the ${limit} s limit"
  exit 1
elif [[ ! -f $result ]]; then
  echo "FAIL drain_check: no result for $test on the faulty copy (build failed, see $log)"
  exit 1
elif [[ $(head -1 "$result") == PASS* ]]; then
  echo "FAIL drain_check: $test passed with the late launch planted"
  exit 1
elif [[ $first != *"$assertion"* ]]; then
  echo "FAIL drain_check: $test failed first on another check: $first"
  exit 1
fi
echo "PASS drain_check: $test fails on $assertion with the late launch planted: $first"
rm -rf "$work"
