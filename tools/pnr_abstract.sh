#!/usr/bin/env bash
# Usage: pnr_abstract.sh OUT_DIR UNIT LAYOUT_DIR STAGE CONFIG
set -euo pipefail

out_dir=$1
unit=$2
layout_dir=$3
stage=$4
config=$5

laypnr=$(command -v laypnr) || { echo "abstract: laypnr is not on PATH" >&2; exit 1; }
[[ -n ${FLOW_HOME:-} ]] || { echo "abstract: FLOW_HOME is not set" >&2; exit 1; }
config=$(cd "$(dirname "$config")" && pwd)/$(basename "$config")
source_dir=$layout_dir/results/asap7/$unit/base
[[ -f $source_dir/$stage.odb ]] || { echo "abstract: no $stage.odb in $source_dir" >&2; exit 1; }
[[ -f $source_dir/$stage.sdc ]] || { echo "abstract: no $stage.sdc in $source_dir" >&2; exit 1; }

# COPY OF THE LAYOUT
# The unit's layout may belong to another run, so its stage is copied
# into a folder of our own and read from there.
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
rm -rf "$out_dir"/{results,logs,objects,reports} "$out_dir/$unit".{lef,gds} "$out_dir/$unit"_*.lib "$out_dir/source.txt"
results_dir=$out_dir/results/asap7/$unit/base
mkdir -p "$results_dir"
for suffix in odb sdc spef gds; do
  if [[ -f $source_dir/$stage.$suffix ]]; then
    cp "$source_dir/$stage.$suffix" "$results_dir/"
  fi
done

# TIMING MODELS AND LEF
status=0
(
  cd "$out_dir"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$unit" \
    OPENROAD_EXE="$laypnr" WORK_HOME="$out_dir" RESULTS_DIR="$results_dir" \
    ABSTRACT_SOURCE="$stage" ABSTRACT_DIR="$out_dir" \
    RUN_SCRIPT="$(dirname "$config")/abstract.tcl" RUN_LOG_NAME_STEM=abstract run
) >"$out_dir/abstract.log" 2>&1 || status=$?
for file in "$unit.lef" "${unit}_WC.lib" "${unit}_BC.lib"; do
  [[ -s $out_dir/$file ]] || status=1
done
if [[ $status -ne 0 ]] || grep -q '^\[ERROR' "$out_dir/abstract.log"; then
  tail -n 20 "$out_dir/abstract.log"
  echo "abstract: no abstract of $unit ($out_dir/abstract.log)" >&2
  exit 1
fi

# GDS
# Only a finished layout has one. The shell of an earlier stage's abstract
# leaves the unit's cell empty in its own GDS.
if [[ -f $results_dir/$stage.gds ]]; then
  cp "$results_dir/$stage.gds" "$out_dir/$unit.gds"
fi
{
  echo "unit $unit"
  echo "stage $stage"
  echo "layout $(cd "$layout_dir" && pwd)"
  echo "layout time $(date -u -r "$source_dir/$stage.odb" '+%Y-%m-%d %H:%M UTC')"
  echo "gds $([[ -f $out_dir/$unit.gds ]] && echo yes || echo no)"
} >"$out_dir/source.txt"
rm -rf "$out_dir/results"
cat "$out_dir/source.txt"
