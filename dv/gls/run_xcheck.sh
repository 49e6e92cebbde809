#!/usr/bin/env bash
# Reset X check of the netlist in Icarus

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
netlist=$(realpath -m "${1:?usage: dv/gls/run_xcheck.sh NETLIST}")
work=$(realpath -m "${BUILD:-build}/gls/xcheck")
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

fail() {
  echo "xcheck: $1"
  echo "0 passed, 1 failed"
  exit 1
}

# Check the tools and inputs
command -v iverilog > /dev/null || fail "iverilog not found"
command -v vvp > /dev/null || fail "vvp not found"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$cells/empty.v" ] || fail "no ASAP7 cell models in $cells"
[ -s "$netlist" ] || fail "netlist $netlist not found"
mkdir -p "$work"

# Compile the netlist with the ASAP7 cell models and the RAM macro models
echo "xcheck: compiling $netlist"
if ! iverilog -g2012 -s tb_xcheck -o "$work/xcheck.vvp" \
    dv/gls/tb_xcheck.sv "$netlist" rtl/ram/macros/*.sv "$cells"/*RVT*.v "$cells/empty.v" \
    > "$work/compile.log" 2>&1; then
  tail -n 20 "$work/compile.log"
  fail "compile failed (see $work/compile.log)"
fi

# Refuse a port whose width does not match the testbench
if grep -E "Port .* expects|padding|Unable to bind|Unknown module" "$work/compile.log"; then
  fail "port or module mismatch (see $work/compile.log)"
fi

# Run from X
echo "xcheck: running"
vvp -n "$work/xcheck.vvp" > "$work/run.log" 2>&1
status=$?
cat "$work/run.log"
if [ "$status" -ne 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$' "$work/run.log"; then
  echo "xcheck: FAILED (see $work/run.log)"
  exit 1
fi
echo "xcheck: passed"
