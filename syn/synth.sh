#!/usr/bin/env bash
# Synthesis and timing of the slice

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:?usage: syn/synth.sh WORK_FOLDER}")
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk")

# Keep TMPDIR short because Yosys's abc can hang on a long one.
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}

mkdir -p "$work"
cd "$work"

# Look up a flow variable
flow_var() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}

# Synthesize
echo "synth: running the flow in $work"
"${flow[@]}" synth

# Time the netlist
results=$(flow_var RESULTS_DIR)
reports=$(flow_var REPORTS_DIR)
echo "synth: timing $results/1_2_yosys.v"
DESIGN_NAME=$(flow_var DESIGN_NAME) \
  SDC_FILE=$(flow_var SDC_FILE) \
  STA_CORNERS="WC BC" \
  STA_WC_LIB_FILES=$(flow_var WC_LIB_FILES) \
  STA_BC_LIB_FILES=$(flow_var BC_LIB_FILES) \
  STA_NETLIST=$results/1_2_yosys.v \
  STA_REPORTS=$reports \
  sta -no_splash -exit "$root/syn/sta.tcl" 2>&1 | tee "$reports/sta.log"

# Summarize
python3 "$root/syn/report.py" "$reports"
