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

# Default cuts of the pipeline model, which keep its run within the time limit. The source
# keeps the full model, so any of them can be set back from the environment.
settings="FAULT=$fault SIDE_SBS=${SIDE_SBS:-0} WRITE_SBS=${WRITE_SBS:-1}"
settings="$settings EARLY_UPDATES=${EARLY_UPDATES:-1} POLICY_MARKERS=${POLICY_MARKERS:-0}"

for model in ${MODELS:-dv/murphi/*.m}; do
  name=$(basename "$model" .m)

  # Set the constants the model has in a copy, and fail on a missing FAULT constant
  cp "$model" "$out/$name.m"
  applied=""
  for setting in $settings; do
    if grep -q "^  ${setting%%=*} : [0-9]*;" "$out/$name.m"; then
      sed -i "s/^  ${setting%%=*} : [0-9]*;/  ${setting%%=*} : ${setting#*=};/" "$out/$name.m"
      applied="$applied $setting"
    fi
  done
  grep -q "^  FAULT : $fault;" "$out/$name.m" || { echo "model: no FAULT constant in $model"; exit 1; }
  echo "model: $name ($applied )"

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
