#!/usr/bin/env bash
# Test runner

set -u
mode=${1:-all}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${BUILD:-build}
jobs=${JOBS:-2}
logs=$build/logs
mkdir -p "$logs"

known_file=dv/tests/cases/known_failures.txt
passed=0
failed=0
known=0
failures=()

# Return 0 when a test, or its run as test:seed, is listed as a known issue
is_known() {
  [ -f "$known_file" ] || return 1
  grep -qE "^$1([[:space:]]|$)" "$known_file" || grep -qE "^${1%%:*}([[:space:]]|$)" "$known_file"
}

# Record one result from a log whose last summary line must say 0 failed
record() {
  local name=$1 status=$2 log=$3 key=${4:-$1}
  if [ "$status" -eq 0 ] && grep -qE '^[A-Za-z]*:? ?[0-9]+ passed, 0 failed' "$log"; then
    echo "PASS  $name"
    passed=$((passed + 1))
  elif is_known "$key"; then
    echo "KNOWN $name (listed known issue, see $log)"
    known=$((known + 1))
  else
    echo "FAIL  $name (see $log)"
    tail -n 5 "$log" | sed 's/^/      /'
    failed=$((failed + 1))
    failures+=("$name")
  fi
}

# Build one Verilator binary, or record a build failure
build_bin() {
  local name=$1 top=$2 dir=$3
  shift 3
  echo "build: $name"
  mkdir -p "$dir"
  if ! verilator --binary --assert --timing -Wno-fatal -j "$jobs" -CFLAGS -O1 \
      "$@" --top-module "$top" -Mdir "$dir" > "$logs/build_$name.log" 2>&1; then
    echo "FAIL  build_$name (see $logs/build_$name.log)"
    tail -n 15 "$logs/build_$name.log" | sed 's/^/      /'
    failed=$((failed + 1))
    failures+=("build_$name")
    return 1
  fi
  return 0
}

# Build and run one program against the reference model
run_c() {
  local name=$1 source=$2 inc
  inc=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
  mkdir -p "$build/ref"
  echo "build: $name"
  if cc -O2 -std=c11 -Idv/refmodel -I"$inc" -o "$build/ref/$name" \
      "$source" dv/refmodel/plc_ref.c -lm > "$logs/build_$name.log" 2>&1; then
    "$build/ref/$name" > "$logs/$name.log" 2>&1
    record "$name" $? "$logs/$name.log"
  else
    echo "FAIL  build_$name (see $logs/build_$name.log)"
    failed=$((failed + 1))
    failures+=("build_$name")
  fi
}

# Reference model self-test and hole-slot study
run_ref() {
  run_c refmodel dv/refmodel/test_ref.c
  run_c holes dv/refmodel/holes.c
}

# Unit testbenches, one folder each
run_unit() {
  local dir name
  for dir in dv/unit/*/; do
    name=unit_$(basename "$dir")
    [ -f "$dir/files.f" ] || { echo "FAIL  $name (no files.f)"; failed=$((failed + 1)); failures+=("$name"); continue; }
    if build_bin "$name" tb "$build/unit/$name" -f "$dir/files.f"; then
      echo "run:   $name"
      "$build/unit/$name/Vtb" > "$logs/$name.log" 2>&1
      record "$name" $? "$logs/$name.log"
    fi
  done
}

# Top-level regression list: test seed defines run-arguments ("-" for none)
run_top() {
  local list=${REGRESSION:-dv/tests/cases/regression.txt}
  [ -f "$list" ] || { echo "FAIL  top (no $list)"; failed=$((failed + 1)); failures+=("top"); return; }
  local par=${PAR:-2} test seed defs args tag i n=0 runs=0
  local -a tags tag_defs run_test run_seed run_defs run_args run_tag names keys cmds logfiles
  local -A known_tag broken

  # Read the list and collect the geometries
  while read -r test seed defs args; do
    case "$test" in ''|'#'*) continue ;; esac
    [ "$defs" = "-" ] && defs=""
    [ "$args" = "-" ] && args=""
    tag=$(echo "top $defs" | tr -c 'A-Za-z0-9\n' '_' | sed 's/__*/_/g; s/_$//')
    if [ -z "${known_tag[$tag]:-}" ]; then
      known_tag[$tag]=1
      tags+=("$tag")
      tag_defs+=("$defs")
    fi
    run_test[runs]=$test
    run_seed[runs]=$seed
    run_defs[runs]=$defs
    run_args[runs]=$args
    run_tag[runs]=$tag
    runs=$((runs + 1))
  done < "$list"

  # Build every geometry, sharing the cores between the builds that run together
  local build_jobs=$(((jobs + par - 1) / par))
  echo "build: ${#tags[@]} top-level geometries, $par at a time"
  for ((i = 0; i < ${#tags[@]}; i++)); do
    mkdir -p "$build/${tags[i]}"
    printf '%s\0' "verilator --binary --assert --timing -Wno-fatal -j $build_jobs -CFLAGS -O1 \
      -f dv/tb/tb.f ${tag_defs[i]} --top-module tb_top -Mdir $build/${tags[i]} \
      > $logs/build_${tags[i]}.log 2>&1; echo \$? > $logs/build_${tags[i]}.rc"
  done | xargs -0 -P "$par" -I{} bash -c '{}'
  for tag in "${tags[@]}"; do
    if [ "$(cat "$logs/build_$tag.rc" 2>/dev/null || echo 1)" != 0 ]; then
      echo "FAIL  build_$tag (see $logs/build_$tag.log)"
      tail -n 15 "$logs/build_$tag.log" | sed 's/^/      /'
      failed=$((failed + 1))
      failures+=("build_$tag")
      broken[$tag]=1
    fi
  done

  # Queue the runs of every geometry that built
  for ((i = 0; i < runs; i++)); do
    tag=${run_tag[i]}
    [ -n "${broken[$tag]:-}" ] && continue
    names[n]="${run_test[i]} seed ${run_seed[i]} ${run_defs[i]:-default}"
    keys[n]=${run_test[i]}:${run_seed[i]}
    logfiles[n]=$logs/${run_test[i]}_${run_seed[i]}_$tag.log
    cmds[n]="$build/$tag/Vtb_top +test=${run_test[i]} +seed=${run_seed[i]} ${run_args[i]} > ${logfiles[n]} 2>&1; echo \$? > ${logfiles[n]}.rc"
    n=$((n + 1))
  done

  # Run the tests in parallel, then report them in list order
  echo "run:   $n top-level tests, $par at a time"
  for ((i = 0; i < n; i++)); do printf '%s\0' "${cmds[i]}"; done |
    xargs -0 -P "$par" -I{} bash -c '{}'
  for ((i = 0; i < n; i++)); do
    record "${names[i]}" "$(cat "${logfiles[i]}.rc" 2>/dev/null || echo 1)" "${logfiles[i]}" "${keys[i]}"
  done
}

case "$mode" in
  ref) run_ref ;;
  unit) run_unit ;;
  top) run_top ;;
  all) run_ref; run_unit; run_top ;;
  *) echo "usage: $0 all|ref|unit|top"; exit 2 ;;
esac

echo "known issues (failing, listed): $known"
[ ${#failures[@]} -eq 0 ] || echo "failing: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
