#!/usr/bin/env bash
# Usage: pnr.sh OUT_DIR TOP FILE_LIST CONFIG
set -euo pipefail

out_dir=$1
top=$2
file_list=$3
config=$4

cores=${PNR_CORES:-4}
tools_dir=$(cd "$(dirname "$0")" && pwd)
laypnr=$(command -v laypnr) || { echo "pnr: laypnr is not on PATH" >&2; exit 1; }
[[ -n ${FLOW_HOME:-} ]] || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
config=$(cd "$(dirname "$config")" && pwd)/$(basename "$config")

platform=$FLOW_HOME/platforms/asap7
macro_cells="fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 fakeram7_256x32"
macro_libs=""
macro_boxes=()
for cell in $macro_cells; do
  macro_libs+=" $platform/lib/NLDM/$cell.lib"
  macro_boxes+=(--blackbox "$cell")
done

# UNITS AS MACROS
# A shell takes the units of PNR_SHELL_UNITS as hard macros, from the
# abstracts in PNR_ABSTRACT_DIR: their WC timing models stand for them in
# synthesis and equivalence, and the flow reads their LEF, both models and
# their GDS through pnr/config.mk. Their sources stay in the synthesis
# read, where the library cell of each name takes the place of the
# module's text (SV-003/cell-text).
shell_units=${PNR_SHELL_UNITS:-}
if [[ -n $shell_units ]]; then
  [[ -n ${PNR_ABSTRACT_DIR:-} ]] || { echo "pnr: PNR_ABSTRACT_DIR is not set" >&2; exit 1; }
  PNR_ABSTRACT_DIR=$(cd "$PNR_ABSTRACT_DIR" && pwd)
  export PNR_ABSTRACT_DIR
  for unit in $shell_units; do
    for file in "$unit.lef" "${unit}_WC.lib" "${unit}_BC.lib" source.txt; do
      [[ -s $PNR_ABSTRACT_DIR/$unit/$file ]] ||
        { echo "pnr: no $file in $PNR_ABSTRACT_DIR/$unit (make pnr-abstract UNIT=$unit)" >&2; exit 1; }
    done
    macro_libs+=" $PNR_ABSTRACT_DIR/$unit/${unit}_WC.lib"
    macro_boxes+=(--blackbox "$unit")
  done
fi

mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
rm -f "$out_dir/results.txt"
for unit in $shell_units; do
  sed "s/^/abstract $unit /" "$PNR_ABSTRACT_DIR/$unit/source.txt"
done >"$out_dir/abstracts.txt"

# SYNTHESIS
# The wrappers of the layout build instantiate the macros themselves, so
# they are read as they are, with no shell, and keep the instance names of
# the reference.
# Synthesis also writes its inner stages, which guide the equivalence
# search and leave the netlist as it is.
stages_dir=$out_dir/synth/stages
if [[ ${PNR_CHECK_ONLY:-0} != 1 ]]; then
rm -rf "$stages_dir"
SYNTH_RAM_WRAPPERS="" SYNTH_MACRO_CELLS="$macro_cells" SYNTH_MACRO_LIBS="$macro_libs" \
  SYNTH_OPTIONS="${SYNTH_OPTIONS:-} -stages $stages_dir" \
  "$tools_dir/synth.sh" "$out_dir/synth" "$top" "$file_list" "$(dirname "$config")/../syn/sm_top.sdc"

# LAYOUT
# The stock flow runs from the netlist of gatesyn, so its own synthesis
# step only copies that file.
rm -rf "$out_dir"/{logs,objects,reports,results}
status=0
(
  cd "$out_dir"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$top" \
    SYNTH_NETLIST_FILES="$out_dir/synth/netlist.v" OPENROAD_EXE="$laypnr" \
    NUM_CORES="$cores" WORK_HOME="$out_dir" ${PNR_FLOW_TARGET:-}
) >"$out_dir/flow.log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  tail -n 30 "$out_dir/flow.log"
  echo "pnr: the flow exited with status $status ($out_dir/flow.log)" >&2
  exit 1
fi
fi

# A run that stops at an earlier stage of the flow, for an early abstract,
# has no routed database to report on.
if [[ -n ${PNR_FLOW_TARGET:-} ]]; then
  echo "pnr: stopped after flow target $PNR_FLOW_TARGET, no report or equivalence"
  exit 0
fi

# REPORT
# Slack by corner and the unrouted net count, from the routed database and
# its extracted parasitics.
(
  cd "$out_dir"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$top" \
    SYNTH_NETLIST_FILES="$out_dir/synth/netlist.v" OPENROAD_EXE="$laypnr" \
    WORK_HOME="$out_dir" RUN_SCRIPT="$(dirname "$config")/report.tcl" RUN_LOG_NAME_STEM=report run
) >"$out_dir/report.log" 2>&1 || { tail -n 20 "$out_dir/report.log"; echo "pnr: the report failed" >&2; exit 1; }
grep '^result ' "$out_dir/report.log" >"$out_dir/results.txt"

# EQUIVALENCE
# eqcheck proves the routed netlist against a reference of the RTL. It
# refuses inputs in its working folder, so they lie one folder below.
eq_dir=$out_dir/eq
rm -rf "$eq_dir"
mkdir -p "$eq_dir/in"
results_dir=$out_dir/results/asap7/$top/base
cp "$results_dir/6_final.v" "$eq_dir/in/net.v"
mapfile -t sources < <(python3 - "$file_list" "$tools_dir" <<'PY'
import sys
from pathlib import Path
sys.path.insert(0, sys.argv[2])
from synth_rams import expand
defines, includes, files = [], [], []
expand(Path(sys.argv[1]).resolve(), defines, includes, files)
print("\n".join([f"-D{d}" for d in defines] + [f"-I{i}" for i in includes] + files))
PY
)
gatesyn ref --top "$top" --ignore-assertions "${macro_boxes[@]}" -o "$eq_dir/in/ref.v" --findings "$eq_dir/findings.txt" \
  "${sources[@]}" >"$eq_dir/ref.log" 2>&1 || { tail -n 20 "$eq_dir/ref.log"; echo "pnr: no reference" >&2; exit 1; }

# The macros come from their libraries rather than from ref.v.boxes,
# because the synthesis stages that guide the search name them too, and
# eqcheck drops every stage when a cell is defined nowhere. Both designs
# then compare the macros at their pins alone, as with the boxes file.
libs=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+="${libs:+, }'$platform/lib/NLDM/asap7sc7p5t_$group'"
done
for lib in $macro_libs; do
  libs+=", '$lib'"
done

# The reference writes undriven bits and x as x (see findings.txt), which
# the netlist may fill with any value.
cat >"$eq_dir/job.yaml" <<YAML
input_paths:
  - 'in/ref.v'
  - 'in/net.v'
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
budget_wall_s: ${PNR_EQ_BUDGET:-1200}
YAML
if [[ -d $stages_dir ]]; then
  echo "hints: ['$stages_dir']" >>"$eq_dir/job.yaml"
fi
cat >>"$eq_dir/job.yaml" <<YAML
report_json: report.json
log_file: eq.log
YAML
eq_status=0
(cd "$eq_dir" && eqcheck --config job.yaml) >"$eq_dir/run.log" 2>&1 || eq_status=$?
grep -h -o "ladder left out: [^.]*" "$eq_dir/run.log" | head -n 1 || true
grep -h "Verdict" "$eq_dir/run.log" | tail -n 1 || true
echo "result equivalence - $eq_status" >>"$out_dir/results.txt"
