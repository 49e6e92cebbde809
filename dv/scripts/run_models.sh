#!/usr/bin/env bash
# Murphi model runs

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=${BUILD:-build}/model
mkdir -p "$out"
command -v rumur > /dev/null || { echo "model: rumur not found (apt-get install rumur)"; exit 1; }

for model in dv/murphi/*.m; do
  name=$(basename "$model" .m)
  echo "model: $name"
  rumur --threads 2 --output "$out/$name.c" "$model"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  timeout 600 "$out/$name" | tee "$out/$name.log" | tail -n 20
done
