#!/usr/bin/env bash
set -uo pipefail

out=${1:-build/model}
mkdir -p "$out"
models=(model/*.m)
if [[ ! -e ${models[0]} ]]; then
  echo "FAIL model: no model/*.m to check"
  exit 1
fi
command -v rumur >/dev/null || { echo "FAIL model: rumur is not installed (apt-get install rumur)"; exit 1; }

failed=0
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  start=$SECONDS
  if ! rumur --threads "${MODEL_THREADS:-2}" --output "$out/$name.c" "$model" >"$out/$name.rumur.log" 2>&1; then
    echo "FAIL $name: rumur could not translate it (see $out/$name.rumur.log)"
    failed=1
    continue
  fi
  if ! gcc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: the generated checker did not compile (see $out/$name.cc.log)"
    failed=1
    continue
  fi
  timeout "${MODEL_TIMEOUT:-300}" "$out/$name" </dev/null >"$out/$name.log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q 'No error found' "$out/$name.log"; then
    echo "PASS $name in $((SECONDS - start)) s: $(grep -m1 -E 'states' "$out/$name.log")"
  else
    echo "FAIL $name (exit $rc, see $out/$name.log)"
    grep -m5 -iE 'error|violated|deadlock' "$out/$name.log" | sed 's/^/  /'
    failed=1
  fi
done
exit $failed
