#!/usr/bin/env bash
# Run the mutant table

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export TABLE=${TABLE:-dv/mutants/mutants.tsv}
waivers=${WAIVERS:-dv/mutants/waivers.tsv}
jobs=${JOBS:-2}
wall=${MUTANT_TIMEOUT:-600}

# Find the row's line: at its number, or the nearest line with that text. Indentation is
# ignored, because reformatting a port list realigns the lines around it.
locate() {
  local file=$1 number=$2 text=$3 hits
  # Take the occurrence nearest the drawn number, unless two are equally near
  hits=$(TEXT=$text NUMBER=$number awk '
    function trim(s) { gsub(/^[ \t]+|[ \t]+$/, "", s); return s }
    trim($0) == trim(ENVIRON["TEXT"]) {
      d = NR - ENVIRON["NUMBER"]; if (d < 0) d = -d; print d, NR }' "$file" 2> /dev/null |
    sort -n | head -n 2)
  [ -n "$hits" ] || return 1
  if [ "$(wc -l <<< "$hits")" -eq 2 ] &&
    [ "$(cut -d ' ' -f 1 <<< "$hits" | uniq | wc -l)" -eq 1 ]; then
    return 1
  fi
  head -n 1 <<< "$hits" | cut -d ' ' -f 2
}

# Check that every row's line is in place, without building anything
if [ "${1:-}" = "--check" ]; then
  placed=0 gone=0
  while IFS=$'\t' read -r id unit file line class operator old new test; do
    if locate "$file" "$line" "$old" > /dev/null; then
      placed=$((placed + 1))
    else
      echo "$id  $file:$line  line gone"
      gone=$((gone + 1))
    fi
  done < <(tail -n +2 "$TABLE")
  echo "$placed passed, $gone failed"
  [ "$gone" -eq 0 ]
  exit
fi

mkdir -p "${BUILD:-build}/mutants"
work=$(cd "${BUILD:-build}/mutants" && pwd)

# Look up the build of one test: file list, top, clock, run arguments
test_setup() {
  case $1 in
    dv/unit/*)
      files=$1/files.f top=tb args="" source=$1/tb.sv ;;
    "dv/tb "*)
      files=dv/tb/tb.f top=tb_top args=${1#dv/tb } source=dv/tb/tb_top.sv ;;
    *) return 1 ;;
  esac
  clock=$(grep -oP '#\d+\s+\K\w+(?=\s*=\s*[!~])' "$source" | head -n 1)
}

# Copy the RTL into a scratch folder and build one test against the copy. The build runs
# inside the folder on relative paths, with dv/ linked back to the tree, so that two
# unmutated copies generate the same C++ and the second one is served by ccache.
build_copy() {
  local dir=$1 test=$2
  rm -rf "$dir"
  mkdir -p "$dir"
  test_setup "$test" || return 1
  cp -r rtl "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  echo "bind $top mutant_watchdog u_mutant_watchdog (.clk_i($clock));" > "$dir/bind.sv"
  if [ -n "${mutated:-}" ]; then
    apply_fault "$dir" || return 2
  fi

  (cd "$dir" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL verilator --binary --assert --timing \
    -Wno-fatal -j 1 -CFLAGS -O1 -f "$files" dv/mutants/mutant_watchdog.sv bind.sv \
    --top-module "$top" -Mdir obj > build.log 2>&1) || return 3

  # Make sure the build read the copy and nothing from rtl/
  if [ -L "$dir/rtl" ] || grep -q "$root/rtl/" "$dir/obj/V${top}__ver.d" ||
    { [ -n "${mutated:-}" ] && ! grep -qE "(^| )$mutated( |$)" "$dir/obj/V${top}__ver.d"; }; then
    echo "build did not use the mutated copy" >> "$dir/build.log"
    return 3
  fi
}

# Swap the row's line in the copy, or fail if the old text is gone
apply_fault() {
  local target=$1/$mutated at
  at=$(locate "$target" "$line" "$old") || return 1
  LINE=$at NEW=$new awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
    "$target" > "$target.new" && mv "$target.new" "$target"
}

# Run one built test under the wall-clock limit
run_copy() {
  local dir=$1 limit=$2
  # shellcheck disable=SC2086
  (cd "$dir" && timeout "$wall" "./obj/V$top" $args +mutant_cycles="$limit" > run.log 2>&1)
}

passed_log() {
  grep -qE '^[A-Za-z]*:? ?[0-9]+ passed, 0 failed' "$1"
}

base_dir() {
  echo "$work/base-$(echo "$1" | tr -c 'A-Za-z0-9\n' '_')"
}

# Baseline: the unmutated test must pass, and sets the cycle limit
if [ "${1:-}" = "--base" ]; then
  dir=$(base_dir "$2")
  mutated=""
  if build_copy "$dir" "$2" && run_copy "$dir" 0 && passed_log "$dir/run.log"; then
    cycles=$(grep -oP 'mutant watchdog: \K\d+(?= cycles)' "$dir/run.log" | tail -n 1)
    echo "pass ${cycles:-0}" > "$dir/result"
    echo "base  $2: passed in ${cycles:-0} cycles"
  else
    echo "fail" > "$dir/result"
    echo "base  $2: not passing (see $dir)"
  fi
  rm -rf "${dir:?}/obj"
  exit 0
fi

# One mutant: copy, apply, build, run
if [ "${1:-}" = "--row" ]; then
  IFS=$'\t' read -r id unit mutated line class operator old new test \
    < <(awk -F '\t' -v id="$2" '$1 == id' "$TABLE")
  dir=$work/$id
  cycles=$(cut -d ' ' -f 2 "$(base_dir "$test")/result")
  build_copy "$dir" "$test"
  case $? in
    0) ;;
    1) status="build error (unknown test $test)" ;;
    2) status="line gone" ;;
    *) status="build error" ;;
  esac
  if [ -z "${status:-}" ]; then
    run_copy "$dir" $((2 * cycles + 10000))
    rc=$?
    if [ $rc -eq 124 ]; then
      status="time-out after ${wall} s (not a kill)"
    elif [ $rc -eq 0 ] && passed_log "$dir/run.log"; then
      status="survived"
    elif grep -q 'mutant watchdog: no finish' "$dir/run.log"; then
      status="killed (cycle watchdog)"
    elif grep -q 'assertion .* failed in' "$dir/run.log"; then
      status="killed (assertion)"
    else
      status="killed (test failed)"
    fi
  fi
  echo "$status" > "$dir/result"
  # Keep the copy and the logs, drop the objects (about 250 MB a build)
  rm -rf "${dir:?}/obj"
  printf '%s  %-16s %-8s %-15s %s\n' "$id" "$unit" "$class" "$operator" "$status"
  exit 0
fi

# Read the waivers, at most two
if [ "$(awk -F '\t' 'NR > 1 && $1 != ""' "$waivers" 2> /dev/null | wc -l)" -gt 2 ]; then
  echo "mutants: more than two waivers in $waivers"
  echo "0 passed, 1 failed"
  exit 1
fi

# Select rows and sort out the ones that cannot run yet
rows=$(awk -F '\t' -v only="${1:-}" 'NR > 1 && $1 != "" && (only == "" || $1 == only)' "$TABLE")
if [ -z "$rows" ]; then
  echo "mutants: no row ${1:-} in $TABLE"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ ! -e dv/mutants/top_ready ]; then
  echo "mutants: top-level tests are not passing yet, so rows that need them are not run"
fi
runnable=$(awk -F '\t' -v ready="$([ -e dv/mutants/top_ready ] && echo 1)" \
  'ready == "1" || $9 !~ /^dv\/tb /' <<< "$rows")
not_run=0

# Build and run each test once without a fault
echo "mutants: $(wc -l <<< "$rows") rows, checking their tests with $jobs jobs"
cut -f 9 <<< "$runnable" | sort -u | grep -v '^$' |
  xargs -d '\n' -P "$jobs" -I {} bash "$0" --base {}

# Run the mutants whose test passes
echo "mutants: running the faults"
: > "$work/queue"
while IFS=$'\t' read -r id unit file line class operator old new test; do
  if [[ "$test" == "dv/tb "* && ! -e dv/mutants/top_ready ]]; then
    reason="not run: top-level tests not passing yet"
  elif ! grep -q '^pass' "$(base_dir "$test")/result" 2> /dev/null; then
    reason="not run: test not passing yet"
  else
    rm -rf "${work:?}/$id"
    echo "$id" >> "$work/queue"
    continue
  fi
  printf '%s  %-16s %-8s %-15s %s\n' "$id" "$unit" "$class" "$operator" "$reason"
  not_run=$((not_run + 1))
done <<< "$rows"
xargs -r -P "$jobs" -I {} bash "$0" --row {} < "$work/queue"

# Count the outcomes
killed=0 failed=0 waived=0
for id in $(cat "$work/queue"); do
  status=$(cat "$work/$id/result" 2> /dev/null || echo "no result")
  reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$waivers" 2> /dev/null)
  if [[ "$status" == killed* ]]; then
    killed=$((killed + 1))
  elif [ "$status" = "survived" ] && [ -n "$reason" ]; then
    echo "$id  survived, waived: $reason"
    waived=$((waived + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "mutants: $killed killed, $failed not killed, $waived waived, $not_run not run"
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
