#!/usr/bin/env bash
set -uo pipefail

BUILD_DIR=${BUILD_DIR:-build}
JOBS=${JOBS:-2}
VERILATOR=${VERILATOR:-verilator}
SBY=${SBY:-sby}
SEEDS=${FORMAL_SEEDS:-"1 2"}
TASKS=${FORMAL_TASKS:-bmc}
SBY_FILE=${FORMAL_SBY:-formal/nhn_formal.sby}
RUN_SIM=${FORMAL_SIM:-yes}
out=$BUILD_DIR/formal
mkdir -p "$out"
status=0

# "none" runs no sby task, only the Verilator runs
[[ $TASKS == none ]] && TASKS=""
if [[ -z $TASKS && $RUN_SIM != yes ]]; then
  echo "FAIL formal: FORMAL_TASKS=none with FORMAL_SIM=no leaves nothing to run"
  exit 1
fi

tools=()
[[ -n $TASKS ]] && tools+=("$SBY" yosys yices-smt2 bitwuzla)
[[ $RUN_SIM == yes ]] && tools+=("$VERILATOR")
for tool in "${tools[@]}"; do
  command -v "$tool" >/dev/null || {
    echo "FAIL formal: $tool is not installed"
    exit 1
  }
done

# the same properties as concurrent assertions, on long random runs of the harness
run_sim() {
  mkdir -p "$out/sim"
  # shellcheck disable=SC2086
  if ! $VERILATOR $VERILATOR_SIM_FLAGS -Mdir "$out/sim/obj" -o sim -f rtl/nhn_formal.f \
    formal/nhn_formal_tb.sv formal/nhn_formal_io.sv formal/nhn_formal_bounds.sv \
    formal/nhn_formal_sim.sv --top-module nhn_formal_sim \
    >"$out/sim.compile.log" 2>&1; then
    echo "formal sim: FAIL build (see $out/sim.compile.log)"
    return 1
  fi
  local result=0
  for seed in $SEEDS; do
    local log=$out/sim.$seed.log
    timeout 600 "$out/sim/obj/sim" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 </dev/null >"$log" 2>&1
    if [[ $? -eq 0 ]] && grep -q '^TEST formal_sim PASSED' "$log"; then
      echo "formal sim seed $seed: PASS"
    else
      echo "formal sim seed $seed: FAIL (see $log)"
      result=1
    fi
    grep '^formal harness:' "$log" | sed 's/^/  /'
  done
  return $result
}

# the simulation takes one job beside the proofs
running=0
if [[ $RUN_SIM == yes ]]; then
  rm -f "$out/sim.rc"
  (
    run_sim
    echo $? >"$out/sim.rc"
  ) >"$out/sim.summary" 2>&1 &
  running=1
fi

# proofs, one sby task per job
for task in $TASKS; do
  if ((running >= JOBS)); then
    wait -n
    running=$((running - 1))
  fi
  "$SBY" -f -d "$out/$task" "$SBY_FILE" "$task" >"$out/$task.log" 2>&1 &
  running=$((running + 1))
done

wait

for task in $TASKS; do
  result=$(awk '{print $1}' "$out/$task/status" 2>/dev/null || echo "no status")
  elapsed=$(sed -n 's/.*Elapsed clock time \[[^]]*\]: //p' "$out/$task.log" | tail -n 1)
  echo "formal $task: ${result:-no status} (${elapsed:-no time}, see $out/$task.log)"
  [[ $result == PASS* ]] || status=1
  sed -n 's/.*Reached cover statement in step \([0-9]*\) at [^ ]* \(.*\)/  \2 reached in step \1/p' \
    "$out/$task.log"
done
if [[ $RUN_SIM == yes ]]; then
  cat "$out/sim.summary"
  [[ $(cat "$out/sim.rc" 2>/dev/null) == 0 ]] || status=1
fi

if [[ $status -ne 0 ]]; then
  echo "formal failed"
  exit 1
fi
echo "formal passed"
