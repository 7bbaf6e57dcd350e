#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 3 || $# -gt 4 ]]; then
  echo "usage: $0 UNIT COUNT SUITE::TEST [control|data]" >&2
  echo "UNIT is a unit name without its prefix (bch, wbuf) or common." >&2
  exit 2
fi

unit=$1
count=$2
test_name=$3
kind=${4:-}
seed=${MUTANT_SEED:-saltmarsh}

root=$(cd "$(dirname "$0")/../.." && pwd)
tool=$root/dv/mutants/mutants.py
cd "$root"

# A fixed byte stream from the seed, so a draw repeats exactly.
random_source() {
  python3 -c '
import hashlib, sys
seed = sys.argv[1].encode()
counter = 0
out = sys.stdout.buffer
try:
    while True:
        out.write(hashlib.sha256(seed + counter.to_bytes(8, "little")).digest())
        counter += 1
except BrokenPipeError:
    pass
' "$1"
}

# UNIT FILES
if [[ $unit == common ]]; then
  files=(rtl/common/*.sv)
else
  files=()
  for file in rtl/sm_"$unit".sv rtl/sm_"$unit"_*.sv; do
    [[ -f $file ]] && files+=("$file")
  done
fi
if [[ ${#files[@]} -eq 0 ]]; then
  echo "draw: no RTL files for unit $unit" >&2
  exit 1
fi

# CANDIDATE LINES
# Comments, blank lines, declarations and lines already in the table are
# left out by the candidates command.
candidates=$(python3 "$tool" candidates "${files[@]}")
if [[ -n $kind ]]; then
  filtered=""
  while IFS= read -r place; do
    if python3 "$tool" faults "${place%:*}" "${place##*:}" | cut -f1 | grep -qx "$kind"; then
      filtered+="$place"$'\n'
    fi
  done <<<"$candidates"
  candidates=$filtered
fi
available=$(grep -c . <<<"$candidates" || true)
if [[ $available -lt $count ]]; then
  echo "draw: only $available candidate lines in $unit" >&2
  exit 1
fi

# DRAW
drawn=$(grep . <<<"$candidates" | shuf -n "$count" --random-source=<(random_source "$seed:$unit:lines"))

while IFS= read -r place; do
  file=${place%:*}
  line=${place##*:}
  options=$(python3 "$tool" faults "$file" "$line")
  if [[ -n $kind ]]; then
    options=$(awk -F'\t' -v kind="$kind" '$1 == kind' <<<"$options")
  fi
  choice=$(shuf -n 1 --random-source=<(random_source "$seed:$place") <<<"$options")
  IFS=$'\t' read -r fault_kind _ new_text <<<"$choice"
  python3 "$tool" add "$unit" "$file" "$line" "$fault_kind" "$new_text" "$test_name"
done <<<"$drawn"
