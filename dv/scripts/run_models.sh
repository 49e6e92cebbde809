#!/usr/bin/env bash
# Murphi model runs

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=${BUILD:-build}/model
mkdir -p "$out"
command -v rumur > /dev/null || { echo "model: rumur not found (apt-get install rumur)"; exit 1; }
fault=${FAULT:-0}

for model in ${MODELS:-dv/murphi/*.m}; do
  name=$(basename "$model" .m)
  echo "model: $name (FAULT $fault)"

  # Set the constants in a copy so that the source keeps FAULT 0 and SIDE_SBS 1. The
  # default run has no traffic to the second set, because the two-set state space does not
  # finish in an hour.
  sed -e "s/^  FAULT : 0;/  FAULT : $fault;/" \
    -e "s/^  SIDE_SBS : 1;/  SIDE_SBS : ${SIDE_SBS:-0};/" "$model" > "$out/$name.m"
  grep -q "^  FAULT : $fault;" "$out/$name.m" || { echo "model: no FAULT constant in $model"; exit 1; }

  echo "model: building $name"
  rumur --threads 2 --output "$out/$name.c" "$out/$name.m"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  echo "model: running $name"
  limit=${MODEL_TIMEOUT:-1800}
  timeout "$limit" "$out/$name" | tee "$out/$name.log" | tail -n 20 || {
    status=$?
    [ "$status" -ne 124 ] || echo "model: $name stopped after $limit s"
    exit "$status"
  }
done
