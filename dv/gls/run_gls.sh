#!/usr/bin/env bash
# Top-level test of the netlist in Verilator

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
netlist=$(realpath -m "${1:?usage: dv/gls/run_gls.sh NETLIST [TEST] [SEED]}")
test=${2:-smoke}
seed=${3:-1}
jobs=${JOBS:-2}
work=$(realpath -m "${BUILD:-build}/gls/sim")
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

fail() {
  echo "gls: $1"
  echo "0 passed, 1 failed"
  exit 1
}

# Check the tools and inputs
command -v verilator > /dev/null || fail "verilator not found"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$cells/empty.v" ] || fail "no ASAP7 cell models in $cells"
[ -s "$netlist" ] || fail "netlist $netlist not found"
mkdir -p "$work"

# Take the testbench list with the netlist, cells and macro models in place of the slice RTL
grep -q '^-f rtl/plc_slice.f' dv/tb/tb.f || fail "dv/tb/tb.f no longer reads rtl/plc_slice.f"
{
  echo "+define+PLC_SETS=64"
  grep '^+incdir' dv/tb/tb.f
  echo "rtl/pkg/plc_pkg.sv"
  ls "$cells"/*RVT*.v "$cells/empty.v"
  echo "$netlist"
  ls rtl/ram/macros/*.sv
  grep -v -e '^-f rtl/plc_slice.f' -e '^+incdir' dv/tb/tb.f
} > "$work/files.f"

# Build with random initial values in place of X
echo "gls: building $test against $netlist"
start=$(date +%s)
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
    --x-initial unique --x-assign unique -j "$jobs" -CFLAGS -O0 \
    -f "$work/files.f" --top-module tb_top -Mdir "$work/obj" > "$work/build.log" 2>&1; then
  tail -n 20 "$work/build.log"
  fail "build failed (see $work/build.log)"
fi
echo "gls: built in $(($(date +%s) - start)) s"

# Run the test
echo "gls: running $test seed $seed"
log=$work/${test}_$seed.log
"$work/obj/Vtb_top" +test="$test" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  > "$log" 2>&1
status=$?
grep -E "^\[[0-9]+\] ($test: |end: )|^TEST |^[0-9]+ passed, [0-9]+ failed$" "$log"
if [ "$status" -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$' "$log"; then
  echo "gls: $test FAILED on the netlist (see $log)"
  exit 1
fi
echo "gls: $test passed on the netlist"
