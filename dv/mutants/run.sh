#!/usr/bin/env bash
# Run the mutant table

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export TABLE=${TABLE:-dv/mutants/mutants.tsv}
waivers=${WAIVERS:-dv/mutants/waivers.tsv}
jobs=${JOBS:-2}
wall=${MUTANT_TIMEOUT:-600}
proof_wall=${PROOF_TIMEOUT:-1800}

# Find the row's line, which must hold the old text exactly at its number. A row whose line
# has moved fails until the table is re-pointed, because a nearby line with the same text
# can be a different statement.
locate() {
  local file=$1 number=$2 text=$3
  [[ "$number" =~ ^[0-9]+$ ]] && [ -f "$file" ] || return 1
  [ "$(sed -n "${number}p" "$file")" = "$text" ] || return 1
  echo "$number"
}

# Check that every row's line is in place, without building anything
if [ "${1:-}" = "--check" ]; then
  placed=0 gone=0
  while IFS=$'\t' read -r id unit file line class operator old new test; do
    if locate "$file" "$line" "$old" > /dev/null; then
      placed=$((placed + 1))
    else
      echo "$id  $file:$line  line not in place"
      gone=$((gone + 1))
    fi
  done < <(tail -n +2 "$TABLE")
  echo "$placed passed, $gone failed"
  [ "$gone" -eq 0 ]
  exit
fi

mkdir -p "${BUILD:-build}/mutants"
work=$(cd "${BUILD:-build}/mutants" && pwd)

# Cache the C++ compiles, also when the script is called outside make
export OBJCACHE=${OBJCACHE-$(command -v ccache > /dev/null && echo ccache)}
export CCACHE_DIR=${CCACHE_DIR:-$(dirname "$work")/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

# Keep every generated C++ file on its own (no output groups). A mutated line then changes
# a few files, and ccache serves the rest from the baseline build of the same testbench.
# The function split and the optimization levels are those of the test builds.
verilate_flags=(--main --exe --assert --timing -Wno-fatal --output-groups 0 --output-split-cfuncs 1000 --verilate-jobs 1)
compile_vars=(OPT_FAST=-O1 OPT_SLOW=-O0)

# Look up the build of one test: file list, top, clock, run arguments
test_setup() {
  case $1 in
    dv/unit/*)
      files=$1/files.f top=tb args="" source=$1/tb.sv ;;
    dv/tb | "dv/tb "*)
      files=dv/tb/tb.f top=tb_top args=${1#dv/tb} source=dv/tb/tb_top.sv ;;
    dv/mutants/eqy/*.eqy)
      return 0 ;;
    *) return 1 ;;
  esac
  clock=$(grep -oP '#\d+\s+\K\w+(?=\s*=\s*[!~])' "$source" | head -n 1)
}

# Name the build that a test runs on: its testbench without the run arguments
config_of() {
  case $1 in
    "dv/tb "*) echo dv/tb ;;
    dv/mutants/eqy/*) echo proof ;;
    *) echo "$1" ;;
  esac
}

slug() {
  echo "$1" | tr -c 'A-Za-z0-9\n' '_'
}

# Copy the RTL into a scratch folder and build one test against the copy. The build runs
# inside the folder on relative paths, with dv/ linked back to the tree, so that the
# unchanged files of every copy generate the same C++ and are served by ccache. The C++
# compile runs as a sub-make without -j, so that it takes its job slots from the schedule.
build_copy() {
  local dir=$1 test=$2 start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  test_setup "$test" || return 1
  cp -r rtl "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  echo "bind $top mutant_watchdog u_mutant_watchdog (.clk_i($clock));" > "$dir/bind.sv"
  if [ -n "${mutated:-}" ]; then
    apply_fault "$dir" || return 2
  fi

  (cd "$dir" && verilator "${verilate_flags[@]}" -f "$files" dv/mutants/mutant_watchdog.sv \
    bind.sv --top-module "$top" -Mdir obj > build.log 2>&1 &&
    make -C obj -f "V$top.mk" "${compile_vars[@]}" >> build.log 2>&1) || return 3
  build_seconds=$((SECONDS - start))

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
  local dir=$1 limit=$2 log=$3 start=$SECONDS status
  # shellcheck disable=SC2086
  (cd "$dir" && timeout "$wall" "./obj/V$top" $args +mutant_cycles="$limit" < /dev/null > "$log" 2>&1)
  status=$?
  run_seconds=$((SECONDS - start))
  return $status
}

# Prove the row's copy equivalent to rtl/ with its eqy script. The script reads the design
# from gold/ (a link to rtl/) and the mutated copy from rtl/, so it must name the row's
# file under both.
prove_copy() {
  local dir=$1 script=$2 start=$SECONDS rc
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  ln -s "$root/rtl" "$dir/gold"
  apply_fault "$dir" || return 2
  if ! grep -q "gold/${mutated#rtl/}" "$script" || ! grep -q "rtl/${mutated#rtl/}" "$script"; then
    echo "proof error: $script does not read $mutated from gold/ and rtl/" > "$dir/proof.log"
    return 3
  fi
  if ! command -v eqy > /dev/null; then
    echo "proof error: eqy not found" > "$dir/proof.log"
    return 3
  fi
  (cd "$dir" && timeout "$proof_wall" eqy -f -j "${PROOF_JOBS:-1}" -d proof "$root/$script" \
    < /dev/null > proof.log 2>&1)
  rc=$?
  run_seconds=$((SECONDS - start))
  [ $rc -eq 124 ] && return 124
  [ $rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$dir/proof.log" && return 0
  return 4
}

passed_log() {
  grep -qE '^[A-Za-z]*:? ?[0-9]+ passed, 0 failed' "$1"
}

base_dir() {
  echo "$work/base-$(slug "$1")"
}

# Baseline: build each testbench once, then run each of its tests without a fault. A
# passing run sets the cycle limit of the test's mutants.
if [ "${1:-}" = "--base" ]; then
  config=$2
  dir=$work/build-$(slug "$config")
  mutated=""
  built=0
  build_seconds=0
  if build_copy "$dir" "$config"; then
    built=1
    echo "base  $config: built in $build_seconds s"
  else
    echo "base  $config: build failed (see $dir/build.log)"
  fi
  while read -r test; do
    [ "$(config_of "$test")" = "$config" ] || continue
    result=$(base_dir "$test")
    rm -rf "$result"
    mkdir -p "$result"
    test_setup "$test"
    if [ "$built" = 1 ] && run_copy "$dir" 0 "$result/run.log" && passed_log "$result/run.log"; then
      cycles=$(grep -oP 'mutant watchdog: \K\d+(?= cycles)' "$result/run.log" | tail -n 1)
      echo "pass ${cycles:-0}" > "$result/result"
      echo "base  $test: passed in ${cycles:-0} cycles, $run_seconds s"
    else
      echo "fail" > "$result/result"
      echo "base  $test: not passing (see $result)"
    fi
  done < "$work/tests"
  rm -rf "${dir:?}/obj"
  exit 0
fi

# One mutant: copy, apply, build, run
if [ "${1:-}" = "--row" ]; then
  IFS=$'\t' read -r id unit mutated line class operator old new test \
    < <(awk -F '\t' -v id="$2" '$1 == id' "$TABLE")
  dir=$work/$id
  build_seconds=0
  run_seconds=0
  status=""
  base=$(cat "$(base_dir "$test")/result" 2> /dev/null || echo "no result")
  if [ "$(config_of "$test")" = proof ]; then
    prove_copy "$dir" "$test"
    case $? in
      0) status="proved (eqy)" ;;
      2) status="line gone" ;;
      3) status="proof error (see $dir/proof.log)" ;;
      124) status="proof time-out after ${proof_wall} s (not a proof)" ;;
      *) status="not proved: $(grep -oE 'DONE \([A-Z]+' "$dir/proof.log" | tail -n 1 | sed 's/DONE (//' || true) (see $dir/proof.log)" ;;
    esac
  elif [[ "$base" != pass* ]]; then
    status="not run: its test fails without the fault"
  else
    build_copy "$dir" "$test"
    case $? in
      0) ;;
      1) status="build error (unknown test $test)" ;;
      2) status="line gone" ;;
      *) status="build error" ;;
    esac
  fi
  if [ -z "$status" ]; then
    cycles=${base#pass }
    run_copy "$dir" $((2 * cycles + 10000)) run.log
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
  mkdir -p "$dir"
  echo "$status" > "$dir/result"
  # Keep the copy and the logs, drop the objects (about 250 MB a build)
  rm -rf "${dir:?}/obj"
  printf '%s  %-16s %-8s %-15s %-40s build %4d s, run %4d s\n' "$id" "$unit" "$class" "$operator" \
    "$status" "$build_seconds" "$run_seconds"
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
not_run=0
moved=0

# Queue the rows whose line is in place, and list the others
: > "$work/queue"
: > "$work/tests"
while IFS=$'\t' read -r id unit file line class operator old new test; do
  if [[ "$test" == "dv/tb "* && ! -e dv/mutants/top_ready ]]; then
    printf '%s  %-16s %-8s %-15s %s\n' "$id" "$unit" "$class" "$operator" \
      "not run: top-level tests not passing yet"
    not_run=$((not_run + 1))
  elif ! locate "$file" "$line" "$old" > /dev/null; then
    printf '%s  %-16s %-8s %-15s %s\n' "$id" "$unit" "$class" "$operator" \
      "line not in place: $file:$line no longer holds the row's text"
    moved=$((moved + 1))
  else
    rm -rf "${work:?}/$id"
    echo "$id $(slug "$(config_of "$test")")" >> "$work/queue"
    echo "$test" >> "$work/tests"
  fi
done <<< "$rows"
sort -u -o "$work/tests" "$work/tests"

# Schedule the baselines and the mutants in one make run, top-level testbench first
# because its baseline build is the longest. Each mutant waits only for the baseline of its
# own testbench, so the unit rows start while the top-level baseline is still building.
schedule=$work/schedule.mk
{
  echo "all:"
  while read -r test; do
    config_of "$test"
  done < "$work/tests" | sort -u | awk '$0 == "proof" { next } $0 == "dv/tb" { print; next } { rest = rest $0 "\n" } END { printf "%s", rest }' |
    while read -r config; do
      printf 'all: base_%s\nbase_%s:\n\t+@bash %s --base %q\n' \
        "$(slug "$config")" "$(slug "$config")" "$0" "$config"
    done
  while read -r id config; do
    if [ "$config" = proof ]; then
      printf 'all: row_%s\nrow_%s:\n\t+@bash %s --row %s\n' "$id" "$id" "$0" "$id"
    else
      printf 'all: row_%s\nrow_%s: base_%s\n\t+@bash %s --row %s\n' "$id" "$id" "$config" "$0" "$id"
    fi
  done < "$work/queue"
} > "$schedule"

echo "mutants: $(wc -l <<< "$rows") rows on $(cut -d ' ' -f 2 "$work/queue" | grep -v '^proof$' | sort -u | wc -l) builds and $(cut -d ' ' -f 2 "$work/queue" | grep -c '^proof$') proofs, $jobs jobs"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -k -s -f "$schedule" -j "$jobs" all

# Count the outcomes
killed=0 proved=0 failed=0 waived=0
for id in $(cut -d ' ' -f 1 "$work/queue"); do
  status=$(cat "$work/$id/result" 2> /dev/null || echo "no result")
  reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$waivers" 2> /dev/null)
  if [[ "$status" == killed* ]]; then
    killed=$((killed + 1))
  elif [[ "$status" == proved* ]]; then
    proved=$((proved + 1))
  elif [ "$status" = "survived" ] && [ -n "$reason" ]; then
    echo "$id  survived, waived: $reason"
    waived=$((waived + 1))
  else
    [ "$status" = "no result" ] && echo "$id  no result"
    failed=$((failed + 1))
  fi
done
failed=$((failed + moved))
echo "mutants: $killed killed, $proved proved, $waived waived, $failed failed, $not_run not run"
echo "$((killed + proved)) passed, $failed failed"
[ "$failed" -eq 0 ]
