#!/usr/bin/env bash
# Usage: elab.sh OUT_DIR TOP FILE_LIST [BLACKBOX_MODULE...]
set -euo pipefail

out_dir=$1
top=$2
file_list=$3
shift 3

mkdir -p "$out_dir"
log=$out_dir/elab.log
record=$out_dir/elab.json
rm -f "$log" "$record"

blackboxes=()
for module in "$@"; do
  blackboxes+=(--blackbox "$module")
done

# READ THE DESIGN
# The run record is checked as well as the exit status, so that a refused
# option or an unreadable input can never look like a clean design.
status=0
gatesyn --run-record "$record" lint \
  --top "$top" \
  --rules chip \
  --no-latches \
  "${blackboxes[@]}" \
  -F "$file_list" >"$log" 2>&1 || status=$?

# VERDICT
failed=0
if [[ $status -ne 0 ]]; then
  echo "elab: gatesyn exited with status $status"
  failed=1
fi

if ! python3 - "$record" "$status" <<'EOF'; then
import json
import sys

path, status = sys.argv[1], int(sys.argv[2])
try:
    with open(path) as handle:
        record = json.load(handle)
except (OSError, ValueError) as error:
    print(f"elab: no usable run record ({error})")
    sys.exit(1)

checks = {check["name"]: check["state"] for check in record.get("checks", [])}
problems = []
if record.get("end") != "pass":
    problems.append(f"run ended as {record.get('end')}")
if record.get("exit_code") != status:
    problems.append(f"record exit code {record.get('exit_code')} differs from {status}")
if checks.get("lint_rules") != "pass":
    problems.append(f"lint rules {checks.get('lint_rules', 'missing')}")
for reason in record.get("reasons", []):
    problems.append(f"{reason.get('code')}: {reason.get('detail')}")
for problem in problems:
    print(f"elab: {problem}")
sys.exit(1 if problems else 0)
EOF
  failed=1
fi

# Latches, loops and driver faults only warn in some readers, so any of
# their codes in the log fails the check even when the run passed. SV-276
# (a read that can pass the end of a table) fails too, because simulation
# and the netlist then disagree.
fault_codes='LINT-[0-9]+|SV-22[67]|SV-23[23]|SV-249|SV-276|WIR-00[1-4]'
if grep -E "^(ERROR|Warning): \[($fault_codes)\]" "$log"; then
  failed=1
fi
if grep -E '^ERROR:' "$log" | grep -vE "\[($fault_codes)\]"; then
  failed=1
fi

if [[ $failed -ne 0 ]]; then
  echo "elab: FAIL ($log)"
  exit 1
fi
grep -E '^Warning:' "$log" || true
echo "elab: $top has no latch, combinational loop, undriven or multiply driven net"
