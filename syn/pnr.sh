#!/usr/bin/env bash
# Unit layouts

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${1:?usage: syn/pnr.sh WORK_FOLDER UNIT[:sb32]...}")
shift
if (($# == 0)); then
  echo "pnr: no units given"
  exit 1
fi

# Keep TMPDIR short because Yosys's abc can hang on a long one.
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-$(nproc)}
export PLC_SETS=${PLC_SETS:-64}
export PLC_ROOT=$root PLC_WORK=$work
# Lay out one unit at a time unless told otherwise, because detailed routing held 12 GB
# for the far scheduler and over 17 GB for the near scheduler at 32 lines.
jobs=${PNR_JOBS:-1}

mkdir -p "$work"

# Run one unit in its own folder
run_unit() {
  local spec=$1 unit=${1%%:*} folder=${1/:/_} size=
  if [[ $spec == *:sb32 ]]; then
    size=PLC_SB_LINES=32
  elif [[ $spec == *:* ]]; then
    echo "pnr: $spec has an unknown size"
    return 1
  fi
  mkdir -p "$PLC_WORK/$folder"
  echo "pnr: $folder started $(date -u +%H:%M)"
  if make -C "$PLC_WORK/$folder" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$PLC_ROOT/syn/config.mk" DESIGN_NAME="$unit" $size \
    >"$PLC_WORK/$folder/flow.log" 2>&1; then
    echo "pnr: $folder finished $(date -u +%H:%M)"
  else
    echo "pnr: $folder failed, see $PLC_WORK/$folder/flow.log"
    return 1
  fi
}
export -f run_unit

# Lay out the units, PNR_JOBS at a time
status=0
printf '%s\n' "$@" | xargs -P "$jobs" -I '{}' bash -c 'run_unit {}' || status=1

# Summarize
python3 "$root/syn/pnr_report.py" "$work" "$@" || status=1
exit $status
