#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 [-n COUNT] SEED UNIT[:MAKE_TARGET]..." >&2
  echo "Draws COUNT (default 30) one-line faults, half of them in control logic, from rtl/UNIT.sv and" >&2
  echo "rtl/UNIT_*.sv and appends them to dv/mutants/table.tsv. The target defaults to test." >&2
  exit 2
}

cd "$(dirname "$0")/../.."
table=dv/mutants/table.tsv
count=30
if [[ ${1:-} == -n ]]; then
  count=$2
  shift 2
fi
(($# >= 2)) || usage
seed=$1
shift

# FIXED OPERATOR LIST
# name, perl pattern of the first match, replacement text
operators=(
  'eq@(?<![=!<>])==(?!=)@!='
  'ne@(?<![=!])!=(?!=)@=='
  'and@&&@||'
  'or@\|\|@&&'
  'lt@(?<![<=])<(?![<=])@<='
  'ge@>=@>'
  'inc@\+ 1(?![\d'"'"'])@+ 2'
  'dec@(?<=\s)- 1(?![\d'"'"'])@- 2'
  'not@~(?=[\w({])@'
  'lnot@!(?=[\w(])@'
  'one@1'"'"'b1@1'"'"'b0'
  'zero@1'"'"'b0@1'"'"'b1'
  'band@(?<![&])&(?![&=])@|'
  'bor@(?<![|])\|(?![|=])@&'
)
control_re='(\bif\s*\(|\bcase[zx]?\s*\(|state|valid|ready|_en(_[dq])?\b|enable|\?)'

# The random stream is a fixed function of the seed, so a draw can be repeated exactly.
stream=$(mktemp)
trap 'rm -f "$stream" "$stream".*' EXIT
{ openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"$seed" </dev/zero 2>/dev/null || true; } |
  head -c 4194304 >"$stream"

# CANDIDATE LINES
# Skipped: comments, declarations, reset branches, assertion macros and the lines they continue on.
for arg in "$@"; do
  unit=${arg%%:*}
  target=${arg#*:}
  [[ $arg == *:* ]] || target=test
  for file in rtl/"$unit".sv rtl/"$unit"_*.sv; do
    [[ -f $file ]] || continue
    awk -v unit="$unit" -v target="$target" -v file="$file" '
      !skip && /`AG_(ASSERT|ASSUME|COVER)/ { skip = 1; depth = 0 }
      skip { depth += gsub(/\(/, "(") - gsub(/\)/, ")"); if (depth <= 0) skip = 0; next }
      /^[[:space:]]*(\/\/|`|import|localparam|parameter|typedef|module|input|output|function|endfunction)/ { next }
      /\t|rst_n/ { next }
      { print unit "\t" target "\t" file "\t" FNR "\t" $0 }
    ' "$file"
  done
done >"$stream.lines"

# keep lines that one operator can change and that no earlier draw took
: >"$stream.cands"
while IFS=$'\t' read -r unit target file line text; do
  if [[ -f $table ]] && awk -F'\t' -v f="$file" -v l="$line" '$3 == f && $4 == l { found = 1 } END { exit !found }' "$table"; then
    continue
  fi
  code=${text%%//*}
  for op in "${operators[@]}"; do
    IFS='@' read -r name pattern _ <<<"$op"
    if PAT=$pattern perl -ne 'exit(!/$ENV{PAT}/)' <<<"$code"; then
      kind=datapath
      grep -Eq "$control_re" <<<"$code" && kind=control
      printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$kind" "$unit" "$target" "$file" "$line" "$text" >>"$stream.cands"
      break
    fi
  done
done <"$stream.lines"

# DRAW
shuf --random-source="$stream" "$stream.cands" >"$stream.shuffled"
control=$((count / 2))
{ grep -P '^control\t' "$stream.shuffled" | head -n "$control" || true
  grep -P '^datapath\t' "$stream.shuffled" | head -n $((count - control)) || true; } >"$stream.drawn"
[[ -f $table ]] || printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >"$table"
# numbers follow the highest id in the table, because rows whose line is gone leave it
next=$(($(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table") + 1))
row=0
while IFS=$'\t' read -r kind unit target file line text; do
  code=${text%%//*}
  applicable=()
  for op in "${operators[@]}"; do
    IFS='@' read -r name pattern _ <<<"$op"
    PAT=$pattern perl -ne 'exit(!/$ENV{PAT}/)' <<<"$code" && applicable+=("$op")
  done
  tail -c +$((row * 4096 + 1)) "$stream" >"$stream.row"
  op=$(printf '%s\n' "${applicable[@]}" | shuf -n 1 --random-source="$stream.row")
  IFS='@' read -r name pattern replacement <<<"$op"
  # the first match inside the code part of the line
  new=$(LINE_TEXT=$text PAT=$pattern REP=$replacement CODE=$code perl -e '
    my $code = $ENV{CODE}; my $rep = $ENV{REP};
    $code =~ s/$ENV{PAT}/$rep/;
    print $code . substr($ENV{LINE_TEXT}, length($ENV{CODE}));')
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$text" "$new" "$target" >>"$table"
  echo "M$(printf %02d "$next") $kind $name $file:$line"
  next=$((next + 1))
  row=$((row + 1))
done <"$stream.drawn"
echo "$row rows drawn, $(grep -cP '^control\t' "$stream.drawn") in control logic"
