#!/usr/bin/env bash
set -uo pipefail

BUILD_DIR=${BUILD_DIR:-build}
JOBS=${JOBS:-2}
VERILATOR=${VERILATOR:-verilator}
SBY=${SBY:-sby}
SEEDS=${FORMAL_SEEDS:-"1 2"}
out=$BUILD_DIR/formal
mkdir -p "$out"
status=0

for tool in "$SBY" yosys bitwuzla "$VERILATOR"; do
  command -v "$tool" >/dev/null || {
    echo "FAIL formal: $tool is not installed"
    exit 1
  }
done

# proofs, one sby task per job
for task in bmc cover; do
  "$SBY" -f -d "$out/$task" formal/nhn_formal.sby "$task" >"$out/$task.log" 2>&1 &
done
wait
for task in bmc cover; do
  result=$(awk '{print $1}' "$out/$task/status" 2>/dev/null || echo "no status")
  elapsed=$(sed -n 's/.*Elapsed clock time \[[^]]*\]: //p' "$out/$task.log" | tail -n 1)
  echo "formal $task: ${result:-no status} (${elapsed:-no time}, see $out/$task.log)"
  [[ $result == PASS* ]] || status=1
done

# the same properties as concurrent assertions, on long random runs of the harness
mkdir -p "$out/sim"
# shellcheck disable=SC2086
if $VERILATOR $VERILATOR_SIM_FLAGS -Mdir "$out/sim/obj" -o sim -f rtl/nhn_formal.f \
    formal/nhn_formal_tb.sv formal/nhn_formal_sim.sv --top-module nhn_formal_sim \
    >"$out/sim.compile.log" 2>&1; then
  for seed in $SEEDS; do
    log=$out/sim.$seed.log
    timeout 600 "$out/sim/obj/sim" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 </dev/null >"$log" 2>&1
    if [[ $? -eq 0 ]] && grep -q '^TEST formal_sim PASSED' "$log"; then
      echo "formal sim seed $seed: PASS"
    else
      echo "formal sim seed $seed: FAIL (see $log)"
      status=1
    fi
    grep '^formal harness:' "$log" | sed 's/^/  /'
  done
else
  echo "formal sim: FAIL build (see $out/sim.compile.log)"
  status=1
fi

if [[ $status -ne 0 ]]; then
  echo "formal failed"
  exit 1
fi
echo "formal passed"
