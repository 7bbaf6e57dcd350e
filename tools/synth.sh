#!/usr/bin/env bash
# Usage: synth.sh OUT_DIR TOP FILE_LIST SDC
set -euo pipefail

out_dir=$1
top=$2
file_list=$3
sdc=$4

threads=${SYNTH_THREADS:-2}
path_count=${SYNTH_PATHS:-200}
reset=${SYNTH_RESET:-rst_n}
ram_wrappers=${SYNTH_RAM_WRAPPERS-sm_ram_1r1w sm_ram_sp}
ram_max_bits=${SYNTH_RAM_MAX_BITS:-4096}
macro_cells=${SYNTH_MACRO_CELLS:-}
macro_libs=${SYNTH_MACRO_LIBS:-}
tools_dir=$(cd "$(dirname "$0")" && pwd)

# The platform's fakeram macros give 218 ps from clock to read data and a
# 50 ps setup at every size, and take about 0.043 um2 a bit.
macro_clock_to_output=218
macro_setup=50
macro_area_per_bit=0.043

fail() {
  echo "synth: $*" >&2
  exit 1
}

command -v gatesyn >/dev/null || fail "gatesyn is not on PATH"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
[[ -f $file_list ]] || fail "no file list $file_list"
[[ -f $sdc ]] || fail "no constraints $sdc"
sdc=$(cd "$(dirname "$sdc")" && pwd)/$(basename "$sdc")

# ASAP7 SLOW CORNER
platform=$FLOW_HOME/platforms/asap7
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  lib=$platform/lib/NLDM/asap7sc7p5t_$group
  [[ -f $lib ]] || fail "missing library $lib"
  libs+=("$lib")
done

# The barred cells are those of the platform's own configuration.
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'
lefs=("$platform/lef/asap7_tech_1x_201209.lef" "$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef")
for lef in "${lefs[@]}"; do
  [[ -f $lef ]] || fail "missing LEF $lef"
done

mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
rm -rf "$out_dir"/{rams,*.log,*.txt,*.json,*.tsv,*.lib,*.tcl,*.args,*.v}

# RAM MACROS
# Every RAM wrapper is read through a shell. Arrays up to the memory limit
# stay the wrapper's own flops. A first elaboration finds the larger ones,
# and each size then becomes a macro cell with the timing of the platform's
# fakeram, as in the layout build.
python3 "$tools_dir/synth_rams.py" probe "$out_dir" "$file_list" "$ram_max_bits" $ram_wrappers

probe_boxes=()
for name in $ram_wrappers; do
  probe_boxes+=(--blackbox "${name}_box")
done
for name in $macro_cells; do
  probe_boxes+=(--blackbox "$name")
done
mapfile -t probe_args <"$out_dir/probe.args"
gatesyn elab --top "$top" --ignore-assertions "${probe_boxes[@]}" -o "$out_dir/probe.v" \
  "${probe_args[@]}" >"$out_dir/probe.log" 2>&1 ||
  { tail -n 20 "$out_dir/probe.log"; fail "elaboration failed ($out_dir/probe.log)"; }

python3 "$tools_dir/synth_rams.py" macros "$out_dir" "$out_dir/probe.v" \
  "$macro_clock_to_output" "$macro_setup" "$macro_area_per_bit"
rm -f "$out_dir/probe.v"

# SYNTHESIS
# The run record is checked beside the exit status, so that a refused
# option or an unreadable input never passes as a result.
status=0
(
  cd "$out_dir"
  SYNTH_LIBS="${libs[*]} $out_dir/rams.lib $macro_libs" \
    SYNTH_LEFS="${lefs[*]}" \
    SYNTH_OPTIONS="${SYNTH_OPTIONS:-}" \
    SYNTH_PATH_GROUPS="${SYNTH_PATH_GROUPS:-}" \
    SYNTH_DONT_USE="$dont_use" \
    gatesyn --run-record run.json "$tools_dir/synth.tcl" "$top" "$out_dir/sources.tcl" "$sdc" \
    "$out_dir" "$threads" "$path_count" "$reset"
) >"$out_dir/synth.log" 2>&1 || status=$?

if [[ $status -ne 0 ]]; then
  tail -n 20 "$out_dir/synth.log"
  fail "gatesyn exited with status $status ($out_dir/synth.log)"
fi
python3 - "$out_dir/run.json" <<'EOF' || fail "the run record does not show a clean run"
import json
import sys

record = json.load(open(sys.argv[1]))
if record.get("end") != "pass" or record.get("exit_code") != 0:
    print(f"synth: run ended as {record.get('end')}, exit code {record.get('exit_code')}")
    sys.exit(1)
EOF

# SUMMARY
python3 "$tools_dir/synth_summary.py" "$out_dir" "$top" >"$out_dir/summary.txt"
cat "$out_dir/summary.txt"
