#!/usr/bin/env bash
# Murphi model runs

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=${BUILD:-build}/model
mkdir -p "$out"
command -v rumur > /dev/null || { echo "model: rumur not found (apt-get install rumur)"; exit 1; }
fault=${FAULT:-0}
limit=${MODEL_TIMEOUT:-300}

# Runs and their cuts. The sources keep the full models, and a cut constant given in the
# environment overrides its value in every pipeline run.
runs=(
  "messages dv/murphi/plc_messages.m"
  "pipeline_set dv/murphi/plc_pipeline.m SETS=1 WRITE_SBS=1 REQUESTS=2 POLICY_MARKERS=0"
  "pipeline_sets dv/murphi/plc_pipeline.m SETS=2 WRITE_SBS=0 REQUESTS=2 POLICY_MARKERS=0"
  "pipeline_overlap dv/murphi/plc_pipeline.m SETS=2 MAIN_SBS=1 WRITE_SBS=0 POLICY_MARKERS=0"
)
overrides="SETS MAIN_SBS SIDE_SBS WRITE_SBS REQUESTS EARLY_UPDATES POLICY_MARKERS"
selected=${RUNS:-messages pipeline_set pipeline_sets pipeline_overlap}

# Fail on a run name that does not exist
for name in $selected; do
  printf '%s\n' "${runs[@]}" | grep -q "^$name " || { echo "model: no run named $name"; exit 1; }
done

for run in "${runs[@]}"; do
  read -r name model settings <<< "$run"
  case " $selected " in
    *" $name "*) ;;
    *) continue ;;
  esac

  # Take each cut constant from the environment when it is set there
  for constant in $overrides; do
    if [ "$model" = dv/murphi/plc_pipeline.m ] && [ -n "${!constant:-}" ]; then
      settings=$(echo " $settings " | sed "s/ $constant=[0-9]* / /")
      settings="$settings $constant=${!constant}"
    fi
  done
  settings="FAULT=$fault $settings"

  # Set the constants in a copy, and fail on a constant the model does not have
  cp "$model" "$out/$name.m"
  for setting in $settings; do
    pattern="^  ${setting%%=*} : [0-9]*;"
    grep -q "$pattern" "$out/$name.m" || { echo "model: no constant ${setting%%=*} in $model"; exit 1; }
    sed -i "s/$pattern/  ${setting%%=*} : ${setting#*=};/" "$out/$name.m"
  done
  echo "model: $name ($(echo $settings))"

  echo "model: building $name"
  rumur --threads 2 --output "$out/$name.c" "$out/$name.m"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  echo "model: running $name (limit $limit s)"
  start=$(date +%s)
  status=0
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 || status=$?
  tail -n 12 "$out/$name.log"
  echo "model: $name finished in $(($(date +%s) - start)) s"
  if [ "$status" -eq 124 ]; then
    echo "model: $name stopped after $limit s, which is not a pass"
    exit 1
  fi
  grep -q "No error found" "$out/$name.log" || { echo "model: $name failed"; exit 1; }
done
