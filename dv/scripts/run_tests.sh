#!/usr/bin/env bash
# Test runner

set -u
mode=${1:-all}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${BUILD:-build}
jobs=${JOBS:-2}
par=${PAR:-2}
list=${REGRESSION:-dv/tests/cases/regression.txt}
top_files=${TOP_FILES:-dv/tb/tb.f}
units=${UNITS:-dv/unit/*/}
logs=$build/logs
coverage=$build/coverage
known_file=dv/tests/cases/known_failures.txt

# Instrument every build for coverage, unless COVERAGE=0
# Split the generated functions at 1000 statements, because GCC takes far longer on the
# 20,000-line evaluation functions than on the same code in pieces (a top-level compile
# drops by about half, a run slows by about 13%). Run-once code (constructors, coverage
# point setup) is compiled at -O0, because it does not show in the run time.
plain_flags=(--binary --assert --timing -Wno-fatal --output-split-cfuncs 1000 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0)
vflags=("${plain_flags[@]}")
if [ "${COVERAGE:-1}" != 0 ]; then
  vflags+=(--coverage-line --coverage-user)
fi

# Print a digest of everything that decides the test and coverage results
fingerprint() {
  {
    echo "${vflags[*]} $list $top_files $units"
    find rtl dv "$list" "$top_files" -type f ! -name '*.pyc' -print0 | sort -z | xargs -0 sha1sum
  } | sha1sum | cut -d ' ' -f 1
}
if [ "$mode" = "--fingerprint" ]; then
  fingerprint
  exit 0
fi

mkdir -p "$logs" "$coverage/data"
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
    result=pass
  elif is_known "$key"; then
    echo "KNOWN $name (listed known issue, see $log)"
    known=$((known + 1))
    result=known
  else
    echo "FAIL  $name (see $log)"
    tail -n 5 "$log" | sed 's/^/      /'
    failed=$((failed + 1))
    failures+=("$name")
    result=fail
  fi
}

fail() {
  echo "FAIL  $1"
  failed=$((failed + 1))
  failures+=("${1%% *}")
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
    fail "build_$name (see $logs/build_$name.log)"
  fi
}

run_ref() {
  run_c refmodel dv/refmodel/test_ref.c
  run_c holes dv/refmodel/holes.c
}

# Job lists for the verilated tests: builds, then runs that wait for their build
build_names=()
build_tops=()
build_args=()
build_flags=()
run_names=()
run_keys=()
run_builds=()
run_logs=()
run_cmds=()
run_data=()

add_build() {
  build_names+=("$1")
  build_tops+=("$2")
  build_args+=("$3")
  build_flags+=("$4")
}

add_run() {
  local name=$1 key=$2 build_name=$3 log=$4 binary=$5 args=$6 data=$7
  run_names+=("$name")
  run_keys+=("$key")
  run_builds+=("$build_name")
  run_logs+=("$log")
  if [ -n "$data" ]; then
    run_cmds+=("$binary $args +verilator+coverage+file+$data > $log 2>&1")
  else
    run_cmds+=("$binary $args > $log 2>&1")
  fi
  run_data+=("$data")
}

# Queue the unit testbenches, one folder each
queue_unit() {
  local dir name
  for dir in $units; do
    name=unit_$(basename "$dir")
    [ -f "$dir/files.f" ] || { fail "$name (no files.f)"; continue; }
    add_build "$name" tb "-f $dir/files.f" "${vflags[*]}"
    add_run "$name" "$name" "$name" "$logs/$name.log" "$build/$name/Vtb" "" \
      "$coverage/data/$name.dat"
  done
}

# Queue the top-level regression: test seed defines run-arguments ("-" for none)
queue_top() {
  [ -f "$list" ] || { fail "top (no $list)"; return; }
  local test seed defs args tag
  local -A seen
  while read -r test seed defs args; do
    case "$test" in '' | '#'*) continue ;; esac
    [ "$defs" = "-" ] && defs=""
    [ "$args" = "-" ] && args=""
    tag=$(echo "top $defs" | tr -c 'A-Za-z0-9\n' '_' | sed 's/__*/_/g; s/_$//')
    if [ -z "${seen[$tag]:-}" ]; then
      seen[$tag]=1
      add_build "$tag" tb_top "-f $top_files $defs" "${vflags[*]}"
    fi
    add_run "$test seed $seed ${defs:-default}" "$test:$seed" "$tag" \
      "$logs/${test}_${seed}_$tag.log" "$build/$tag/Vtb_top" "+test=$test +seed=$seed $args" \
      "$coverage/data/${test}_${seed}_$tag.dat"
  done < "$list"
}

# Run every queued build and run through make, so that a run starts as soon as its build is done
run_jobs() {
  local count=${#build_names[@]} build_jobs i mk=$build/jobs/tests.mk
  [ "$count" -gt 0 ] || return
  build_jobs=$(((jobs + par - 1) / par))
  rm -rf "$build/jobs"
  mkdir -p "$build/jobs"
  echo "all:" > "$mk"

  # Write one script per build
  for ((i = 0; i < count; i++)); do
    rm -f "$logs/build_${build_names[i]}.rc"
    cat > "$build/jobs/build_${build_names[i]}.sh" << EOF
echo "build: ${build_names[i]}"
mkdir -p $build/${build_names[i]}
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL verilator ${build_flags[i]} -j $build_jobs ${build_args[i]} --top-module ${build_tops[i]} \\
  -Mdir $build/${build_names[i]} > $logs/build_${build_names[i]}.log 2>&1
echo \$? > $logs/build_${build_names[i]}.rc
[ "\$(cat $logs/build_${build_names[i]}.rc)" = 0 ]
EOF
    printf 'build_%s:\n\t@bash %s\n' "${build_names[i]}" "$build/jobs/build_${build_names[i]}.sh" >> "$mk"
  done

  # Write one script per run, after its build
  for ((i = 0; i < ${#run_names[@]}; i++)); do
    rm -f "${run_logs[i]}.rc"
    cat > "$build/jobs/run_$i.sh" << EOF
echo "run:   ${run_names[i]}"
${run_cmds[i]}
echo \$? > ${run_logs[i]}.rc
EOF
    printf 'run_%s: build_%s\n\t@bash %s\n' "$i" "${run_builds[i]}" "$build/jobs/run_$i.sh" >> "$mk"
    printf 'all: run_%s\n' "$i" >> "$mk"
  done

  echo "tests: $count builds and ${#run_names[@]} runs, $par at a time, $build_jobs compile jobs a build"
  make -k -s -f "$mk" -j "$par" all 2> "$logs/jobs.log"

  # Report the builds, then the runs in list order
  for ((i = 0; i < count; i++)); do
    if [ "$(cat "$logs/build_${build_names[i]}.rc" 2> /dev/null || echo 1)" != 0 ]; then
      fail "build_${build_names[i]} (see $logs/build_${build_names[i]}.log)"
      tail -n 15 "$logs/build_${build_names[i]}.log" | sed 's/^/      /'
    fi
  done
  # Count coverage from passing runs only, because a run that ends in $fatal writes no data
  for ((i = 0; i < ${#run_names[@]}; i++)); do
    if [ -f "${run_logs[i]}.rc" ]; then
      record "${run_names[i]}" "$(cat "${run_logs[i]}.rc")" "${run_logs[i]}" "${run_keys[i]}"
    else
      result=fail
    fi
    if [ -z "${run_data[i]}" ]; then
      continue
    elif [ "$result" = pass ]; then
      echo "${run_data[i]}" >> "$coverage/expected.txt"
    else
      echo "$result ${run_names[i]}" >> "$coverage/not_counted.txt"
    fi
  done
}

# Clear the coverage data of the parts that run now
start=$SECONDS
: > "$coverage/expected.txt"
: > "$coverage/not_counted.txt"
rm -f "$coverage/stamp"
case "$mode" in
  ref) run_ref ;;
  unit) rm -f "$coverage"/data/unit_*.dat; queue_unit; run_jobs ;;
  top) find "$coverage/data" -name '*.dat' ! -name 'unit_*' -delete; queue_top; run_jobs ;;
  all)
    rm -f "$coverage"/data/*.dat
    run_ref
    queue_top
    queue_unit
    run_jobs
    fingerprint > "$coverage/stamp"
    ;;
  *) echo "usage: $0 all|ref|unit|top|--fingerprint"; exit 2 ;;
esac

echo "tests: $((SECONDS - start)) s"
echo "known issues (failing, listed): $known"
[ ${#failures[@]} -eq 0 ] || echo "failing: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
