#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/table.tsv
out=${BUILD:-build}/mutants
[[ $out == /* ]] || out=$root/$out

# wall-clock seconds per mutant, mutants at once
limit=${MUTANT_TIMEOUT:-1200}
jobs=${MUTANT_JOBS:-2}

# ONE RUN ON A COPY
# With the id "base" the copy is left as it is, which tells whether the test passes at all.
if [[ ${1:-} == --one ]]; then
  if [[ $2 == base ]]; then
    id=base-$3 unit=- file=- line=- test=$3
  else
    IFS=$'\t' read -r id unit file line old new test < <(awk -F'\t' -v id="$2" '$1 == id' "$table")
  fi
  work=$(mktemp -d)
  trap 'rm -rf "$work"' EXIT
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xf -
  if [[ $file != - ]] && ! OLD=$old NEW=$new LINE=$line awk '
      FNR == ENVIRON["LINE"] { if ($0 != ENVIRON["OLD"]) bad = 1; else $0 = ENVIRON["NEW"] }
      { print }
      END { exit bad }' "$root/$file" >"$work/$file"; then
    result=line-gone
  else
    timeout "$limit" make -C "$work" BUILD=build JOBS=2 "$test" >"$out/$id.log" 2>&1
    status=$?
    if ((status == 0)); then result=survived
    elif ((status == 124)); then result=timeout
    elif grep -q '^FAIL ' "$out/$id.log"; then result=killed
    else result=build-error
    fi
  fi
  printf '%s\t%s\t%s:%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$test" "$result" | tee "$out/$id.result"
  exit 0
fi

# ROWS OF THE UNITS GIVEN, ALL ROWS WITHOUT
mkdir -p "$out"
rm -f "$out"/*.result
rows=$(awk -F'\t' -v units=" $* " 'NR > 1 && (units == "  " || index(units, " " $2 " ")) { print $1 "\t" $7 }' "$table")
[[ -n $rows ]] || { echo "no rows for: $*"; exit 1; }

# a test that fails without a fault kills nothing
cut -f2 <<<"$rows" | sort -u | xargs -r -P "$jobs" -n 1 "$0" --one base >/dev/null
broken=$(awk -F'\t' '$5 != "survived" { print $4 }' "$out"/base-*.result)
if [[ -n $broken ]]; then
  echo "tests failing without a fault: $broken"
  exit 1
fi
rm -f "$out"/base-*.result

cut -f1 <<<"$rows" | xargs -r -P "$jobs" -n 1 "$0" --one
# a survivor shown to be equivalent is waived in waivers.tsv with its reason, at most two in all
waivers=dv/mutants/waivers.tsv
(($(grep -vc '^id' "$waivers") <= 2)) || { echo "more than two waivers in $waivers"; exit 1; }
cat "$out"/*.result | awk -F'\t' -v waivers="$waivers" '
  BEGIN { while ((getline line < waivers) > 0) { split(line, f, "\t"); waived[f[1]] = 1 } }
  $5 == "survived" && ($1 in waived) { $5 = "waived"; print $1 " survived, waived as equivalent" }
  { count[$5]++; if ($5 == "survived") bad++ }
  END {
    printf "%d killed, %d survived, %d waived, %d build-error, %d timeout, %d line-gone\n",
      count["killed"], count["survived"], count["waived"], count["build-error"], count["timeout"],
      count["line-gone"]
    exit bad > 0
  }'
