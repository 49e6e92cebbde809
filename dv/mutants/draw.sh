#!/usr/bin/env bash
# Draw the mutant table

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=${TABLE:-dv/mutants/mutants.tsv}
seed=${SEED:-porgy-llc-mutants-1}
per_class=${PER_CLASS:-15}

# Refuse to redraw
if [ -e "$table" ]; then
  echo "draw: $table exists, a later draw only appends rows" >&2
  exit 1
fi

# Map each RTL file to the test that should catch its faults
test_of() {
  case $1 in
    plc_front_end) echo dv/unit/front_end ;;
    plc_resp_sched | plc_resp_order | plc_decode | plc_find_first) echo dv/unit/resp_sched ;;
    plc_attach) echo dv/unit/attach ;;
    plc_csr) echo dv/unit/csr ;;
    plc_victim_sel | plc_vsel_*) echo dv/unit/victim_sel ;;
    plc_predictor) echo dv/unit/predictor ;;
    plc_miss_engine | plc_hazard_cam | plc_mshr_*) echo dv/unit/miss_engine ;;
    plc_hold_queue) echo dv/unit/hold_queue ;;
    plc_set_chain) echo dv/unit/set_chain ;;
    plc_near_sched) echo dv/unit/near_sched ;;
    plc_tag_* | plc_victim_list | plc_wb_engine | plc_wb_match | plc_far_sched | plc_slice)
      echo "dv/tb +test=random +seed=1" ;;
    *) echo "draw: no test for $1" >&2; exit 1 ;;
  esac
}

# Seeded byte stream, so the shuffle can be repeated
random_bytes() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"$seed-$1" < /dev/zero 2> /dev/null
}

files=$(ls rtl/*/plc_*.sv | grep -v -e '^rtl/pkg/' -e '^rtl/ram/' -e 'plc_reset_sync')
scan=$(mktemp)
rows=$(mktemp)
trap 'rm -f "$scan" "$rows"' EXIT

# List every line that at least one operator can change
echo "draw: scanning $(echo "$files" | wc -l) files"
# shellcheck disable=SC2086
perl dv/mutants/mutate.pl scan $files > "$scan"
echo "draw: $(grep -c $'^control\t' "$scan") control and $(grep -c $'^data\t' "$scan") data lines eligible"

# Draw each class, then number the rows in file order
picked=$(for class in control data; do
  grep $'^'"$class"$'\t' "$scan" | shuf -n "$per_class" --random-source=<(random_bytes "$class")
done | sort -t $'\t' -k2,2 -k3,3n)

# Pick each fault and write the table
{
  printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n'
  n=0
  while IFS=$'\t' read -r class file line text; do
    n=$((n + 1))
    id=$(printf 'm%02d' "$n")
    unit=$(basename "$file" .sv)
    mutant=$(perl dv/mutants/mutate.pl apply "$file" "$line" "$n")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$class" "$mutant" "$(test_of "$unit")"
  done <<< "$picked"
} > "$rows"
mv "$rows" "$table"
echo "draw: wrote $(($(wc -l < "$table") - 1)) rows to $table"
