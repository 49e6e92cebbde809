#!/usr/bin/env bash
# Coverage of the RTL

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${BUILD:-build}
coverage=$build/coverage
exclusions=${EXCLUSIONS:-dv/coverage/exclusions.txt}

for tool in verilator_coverage python3; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done

# Reuse the data of the last full test run when no source changed since, else run the tests
if [ -f "$coverage/stamp" ] && [ "$(cat "$coverage/stamp")" = "$(bash dv/scripts/run_tests.sh --fingerprint)" ]; then
  echo "coverage: sources unchanged since the last make test, using its data"
else
  echo "coverage: running the tests"
  bash dv/scripts/run_tests.sh all || echo "coverage: some tests failed, see above"
fi

# Check that every passing run left its data file. Failing runs are not counted, and only
# the listed known failures may be among them.
expected=$coverage/expected.txt
[ -s "$expected" ] || { echo "coverage: no run list in $expected"; echo "0 passed, 1 failed"; exit 1; }
missing=0
while read -r data; do
  if [ ! -s "$data" ]; then
    echo "FAIL  missing coverage file $data"
    missing=$((missing + 1))
  fi
done < "$expected"
while read -r result name; do
  if [ "$result" = known ]; then
    echo "coverage: not counted, listed known failure: $name"
  else
    echo "FAIL  not counted, failing run: $name"
    missing=$((missing + 1))
  fi
done < "$coverage/not_counted.txt"
[ "$missing" -eq 0 ] || { echo "0 passed, $missing failed"; exit 1; }

# Merge the runs, then annotate the sources for reading
echo "coverage: merging $(wc -l < "$expected") data files"
rm -rf "$coverage/annotated"
if ! xargs verilator_coverage --write "$coverage/merged.dat" < "$expected" > "$coverage/merge.log" 2>&1; then
  echo "FAIL  verilator_coverage merge (see $coverage/merge.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
verilator_coverage --annotate "$coverage/annotated" --annotate-min 1 "$coverage/merged.dat" \
  > "$coverage/annotate.log" 2>&1 || echo "coverage: annotation failed (see $coverage/annotate.log)"
verilator_coverage --write-info "$coverage/merged.info" "$coverage/merged.dat" \
  >> "$coverage/annotate.log" 2>&1 || echo "coverage: lcov export failed (see $coverage/annotate.log)"

# Report per unit and in total
python3 dv/coverage/report.py "$coverage/merged.dat" --exclusions "$exclusions" \
  --known dv/tests/cases/known_failures.txt --uncovered "$coverage/uncovered.txt"
