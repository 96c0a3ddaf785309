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

# size constants, each written NAME=VALUE
case ${MODEL_CONFIG:-quick} in
  quick) settings=() ;;
  full) settings=(BothLines=true MaxOutstanding=3 EveryRequest=true) ;;
  *)
    echo "FAIL model: MODEL_CONFIG must be quick or full"
    exit 1
    ;;
esac
read -r -a extra <<<"${MODEL_SET:-}"
settings+=("${extra[@]}")

# a setting that names no constant of any model is an error, not a no-op
for setting in "${settings[@]}"; do
  if [[ ! $setting =~ ^[A-Za-z]+=[A-Za-z0-9]+$ ]] || ! grep -qE "^  ${setting%%=*}: " "${models[@]}"; then
    echo "FAIL model: $setting sets no constant of model/*.m"
    exit 1
  fi
done

failed=0
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  if [[ -n ${MODEL_ONLY:-} && $name != "$MODEL_ONLY" ]]; then
    continue
  fi

  cp "$model" "$out/$name.m"
  for setting in "${settings[@]}"; do
    sed -i -E "s/^(  ${setting%%=*}: ).*;/\1${setting#*=};/" "$out/$name.m"
  done

  start=$SECONDS
  if ! rumur --threads "${MODEL_THREADS:-2}" --output "$out/$name.c" "$out/$name.m" >"$out/$name.rumur.log" 2>&1; then
    echo "FAIL $name: rumur could not translate it (see $out/$name.rumur.log)"
    failed=1
    continue
  fi
  if ! gcc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: the generated checker did not compile (see $out/$name.cc.log)"
    failed=1
    continue
  fi

  # MODEL_MEMORY caps the checker's address space in MB, and MODEL_TIMEOUT=0 lets it run to the end
  measure=()
  if [[ -x /usr/bin/time ]]; then measure=(/usr/bin/time -f '%M' -o "$out/$name.peak"); fi
  (
    if [[ -n ${MODEL_MEMORY:-} ]]; then ulimit -v $((MODEL_MEMORY * 1024)); fi
    exec "${measure[@]}" timeout "${MODEL_TIMEOUT:-300}" stdbuf -oL "$out/$name" </dev/null
  ) >"$out/$name.log" 2>&1
  rc=$?
  peak=""
  if [[ -s $out/$name.peak ]]; then peak=", peak $(($(tail -n1 "$out/$name.peak") / 1024)) MB"; fi
  if [[ $rc -eq 0 ]] && grep -q 'No error found' "$out/$name.log"; then
    echo "PASS $name in $((SECONDS - start)) s$peak: $(grep -A2 'State Space Explored' "$out/$name.log" | grep -m1 -E 'rules fired' | sed 's/^[[:space:]]*//')"
  else
    echo "FAIL $name (exit $rc, see $out/$name.log)"
    grep -m5 -iE 'error|violated|deadlock|memory' "$out/$name.log" | sed 's/^/  /'
    tail -n1 "$out/$name.log" | sed 's/^/  /'
    failed=1
  fi
done
exit $failed
