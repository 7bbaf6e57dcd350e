#!/usr/bin/env bash
# Usage: pnr_assembly.sh OUT_DIR FILE_LIST CONFIG UNIT...
set -euo pipefail

out_dir=$1
file_list=$2
config=$3
shift 3
units=("$@")

tools_dir=$(cd "$(dirname "$0")" && pwd)
laypnr=$(command -v laypnr) || { echo "assembly: laypnr is not on PATH" >&2; exit 1; }
[[ -n ${FLOW_HOME:-} ]] || { echo "assembly: FLOW_HOME is not set" >&2; exit 1; }
config=$(cd "$(dirname "$config")" && pwd)/$(basename "$config")
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
abstract_dir=$out_dir/abstract

# UNIT MODELS
# Every unit must have its abstract, or the run stops here.
platform=$FLOW_HOME/platforms/asap7
macro_cells="fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 fakeram7_256x32"
macro_libs=""
for cell in $macro_cells; do
  macro_libs+=" $platform/lib/NLDM/$cell.lib"
done
for unit in "${units[@]}"; do
  for file in "$unit.lef" "${unit}_WC.lib" "${unit}_BC.lib" source.txt; do
    [[ -s $abstract_dir/$unit/$file ]] ||
      { echo "assembly: no $file in $abstract_dir/$unit" >&2; exit 1; }
  done
  macro_libs+=" $abstract_dir/$unit/${unit}_WC.lib"
done

# A unit that is given a parameter at the top (sm_chan takes CHANNEL) keeps
# its text in the synthesis read, because gatesyn refuses a parameter on a
# cell whose module it has not read (SV-001). With the text read, the cell
# still takes the module's place and the parameter only warns
# (SV-003/cell-parameter). The other units' texts are left out.
text_units=${ASSEMBLY_TEXT_UNITS-sm_chan}
for unit in "${units[@]}"; do
  [[ " $text_units " == *" $unit "* ]] || macro_cells+=" $unit"
done
rm -f "$out_dir/results.txt"
for unit in "${units[@]}"; do
  sed "s/^/abstract $unit /" "$abstract_dir/$unit/source.txt"
done >"$out_dir/abstracts.txt"

# SYNTHESIS
# The units' WC models are read after the platform's libraries, so the
# library cell of each unit takes the place of its module's text
# (SV-003/cell-text) and only the logic of sm_top itself is built.
start=$SECONDS
SYNTH_RAM_WRAPPERS="" SYNTH_MACRO_CELLS="$macro_cells" SYNTH_MACRO_LIBS="$macro_libs" \
  "$tools_dir/synth.sh" "$out_dir/synth" sm_top "$file_list" "$(dirname "$config")/../syn/sm_top.sdc"
echo "assembly: synthesis took $((SECONDS - start)) s"

# STATIC TIMING
# laypnr runs the timing script through the flow scripts, which give it the
# platform's libraries and LEF of pnr/config.mk. The flow's run target
# drops laypnr's exit status, so the script's last line is checked.
start=$SECONDS
rm -rf "$out_dir"/{logs,objects,reports,results}
(
  cd "$out_dir"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME=sm_top \
    OPENROAD_EXE="$laypnr" WORK_HOME="$out_dir" NUM_CORES="${PNR_CORES:-2}" \
    ASSEMBLY_NETLIST="$out_dir/synth/netlist.v" ASSEMBLY_ABSTRACT_DIR="$abstract_dir" \
    ASSEMBLY_UNITS="${units[*]}" ASSEMBLY_REPORT_DIR="$out_dir" \
    RUN_SCRIPT="$(dirname "$config")/assembly.tcl" RUN_LOG_NAME_STEM=assembly run
) >"$out_dir/timing.log" 2>&1 || true
echo "assembly: timing took $((SECONDS - start)) s"
grep '^result ' "$out_dir/timing.log" >"$out_dir/results.txt" || true
cat "$out_dir/results.txt"
if grep -q '^\[ERROR' "$out_dir/timing.log" || ! grep -q '^assembly pass$' "$out_dir/timing.log"; then
  grep -E '^\[ERROR|^assembly ' "$out_dir/timing.log" | tail -n 30 || tail -n 30 "$out_dir/timing.log"
  echo "assembly: the assembled top fails ($out_dir/timing.log)" >&2
  exit 1
fi
echo "assembly: pass ($out_dir/paths_*.txt)"
