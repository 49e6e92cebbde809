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
  local built=" " test seed defs args tag dir n=0
  local -a names keys cmds logfiles
  while read -r test seed defs args; do
    case "$test" in ''|'#'*) continue ;; esac
    [ "$defs" = "-" ] && defs=""
    [ "$args" = "-" ] && args=""
    tag=$(echo "top $defs" | tr -c 'A-Za-z0-9\n' '_' | sed 's/__*/_/g; s/_$//')
    dir=$build/$tag
    if [[ "$built" != *" $tag "* && "$built" != *" $tag:failed "* ]]; then
      # shellcheck disable=SC2086
      if build_bin "$tag" tb_top "$dir" -f dv/tb/tb.f $defs; then
        built="$built$tag "
      else
        built="$built$tag:failed "
      fi
    fi
    [[ "$built" == *" $tag:failed "* ]] && continue
    names[n]="$test seed $seed ${defs:-default}"
    keys[n]=$test:$seed
    logfiles[n]=$logs/${test}_${seed}_$tag.log
    cmds[n]="$dir/Vtb_top +test=$test +seed=$seed $args > ${logfiles[n]} 2>&1; echo \$? > ${logfiles[n]}.rc"
    n=$((n + 1))
  done < "$list"

  # Run the tests in parallel, then report them in list order
  echo "run:   $n top-level tests, ${PAR:-2} at a time"
  for ((i = 0; i < n; i++)); do printf '%s\0' "${cmds[i]}"; done |
    xargs -0 -P "${PAR:-2}" -I{} bash -c '{}'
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
