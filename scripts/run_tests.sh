#!/usr/bin/env bash
set -uo pipefail

BUILD_DIR=${BUILD_DIR:-build}
JOBS=${JOBS:-2}
VERILATOR=${VERILATOR:-verilator}
VERILATOR_SIM_FLAGS=${VERILATOR_SIM_FLAGS:---binary --timing --assert -Wno-fatal -Wno-lint -Wno-style}
TEST_TIMEOUT=${TEST_TIMEOUT:-600}
TOP_LIST=dv/tb/tests.list
UNIT_LIST=dv/unit/tests.list
KNOWN=dv/known_issues.txt
ONLY=${ONLY:-}
MATCH=${MATCH:-}
SIM_PRUNE=${SIM_PRUNE:-no}
EXTRA_FILES=${EXTRA_FILES:-}
SIM_ARGS=${SIM_ARGS:-}

# what the benches are built from, so that later steps can tell whether these results are current
source_hash() {
  {
    echo "$VERILATOR $VERILATOR_SIM_FLAGS $EXTRA_FILES"
    find rtl dv/tb dv/unit dv/cover -type f | sort | xargs sha1sum
  } | sha1sum | cut -d ' ' -f 1
}
if [[ ${1:-} == --source-hash ]]; then
  source_hash
  exit 0
fi

# The regression mode runs the random tests on seeds of its own in a folder of its own, so the
# results and coverage data of make test stay as they were.
regress=0
if [[ ${1:-} == --regress ]]; then
  regress=1
  REGRESS_SEEDS=${REGRESS_SEEDS:-20}
  REGRESS_FIRST=${REGRESS_FIRST:-101}
  out=$BUILD_DIR/regress
else
  out=$BUILD_DIR/test
fi
mkdir -p "$out"
rm -rf "$out/coverage"
mkdir -p "$out/coverage"
if [[ $regress -eq 0 ]]; then
  source_hash >"$out/source.sha"
  echo "${ONLY:-all}${MATCH:+ $MATCH}" >"$out/scope.txt"
fi
: >"$out/plan.txt"
: >"$out/bins.txt"
failed_setup=0

# test plan: build, bench, name, seed
read_list() {
  local list=$1 kind=$2
  grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r build name seed; do
    if [[ $kind == top ]]; then
      echo "$build tb $name $seed"
    else
      echo "$build ${name%%/*} $name $seed"
    fi
  done
}

if [[ -f $TOP_LIST ]]; then
  read_list "$TOP_LIST" top >>"$out/plan.txt"
else
  echo "FAIL setup: $TOP_LIST is missing, so no top-level test can run"
  failed_setup=1
fi
if [[ -f $UNIT_LIST ]]; then
  read_list "$UNIT_LIST" unit >>"$out/plan.txt"
else
  echo "FAIL setup: $UNIT_LIST is missing"
  failed_setup=1
fi
if [[ -n $ONLY ]]; then
  awk -v only="$ONLY" '$1 " " $3 == only || $3 == only' "$out/plan.txt" >"$out/plan.only"
  mv "$out/plan.only" "$out/plan.txt"
fi
if [[ -n $MATCH ]]; then
  awk -v match_re="$MATCH" '($1 " " $3) ~ match_re' "$out/plan.txt" >"$out/plan.only"
  mv "$out/plan.only" "$out/plan.txt"
fi

# random tests: names starting with random, at the top or in a unit bench, and top-level
# tests listed with a seed of their own
if [[ $regress -eq 1 ]]; then
  awk '{leaf = $3; sub(/.*\//, "", leaf)} leaf ~ /^random/ || ($2 == "tb" && $4 != 1) {print $1, $2, $3}' \
    "$out/plan.txt" | sort -u | while read -r build bench name; do
    for ((k = 0; k < REGRESS_SEEDS; k++)); do
      echo "$build $bench $name $((REGRESS_FIRST + k))"
    done
  done >"$out/plan.seeds"
  mv "$out/plan.seeds" "$out/plan.txt"
  echo "regress: $(wc -l <"$out/plan.txt") runs, seeds $REGRESS_FIRST to $((REGRESS_FIRST + REGRESS_SEEDS - 1))"
fi
awk '{print $1, $2}' "$out/plan.txt" | sort -u >"$out/bins.txt"

# compile
compile() {
  local build=$1 bench=$2 dir top flist
  dir=$BUILD_DIR/sim/$build/$bench
  if [[ $bench == tb ]]; then
    top=nhn_tb_top
    flist=dv/tb/tb.f
  else
    top=nhn_${bench}_tb
    flist=dv/unit/$bench/$bench.f
  fi
  mkdir -p "$dir"
  if [[ ! -f $flist ]]; then
    echo "missing file list $flist" >"$dir/compile.log"
    return 1
  fi
  # shellcheck disable=SC2086
  if $VERILATOR $VERILATOR_SIM_FLAGS -j "$JOBS" -Mdir "$dir/obj" -o sim \
      -f "rtl/nhn_$build.f" -f "$flist" $EXTRA_FILES --top-module "$top" >"$dir/compile.log" 2>&1; then
    echo "built $build $bench"
    # the objects of a large bench take about 300 MB, and the tests need only the binary
    if [[ $SIM_PRUNE == yes ]]; then
      find "$dir/obj" -mindepth 1 ! -name sim -delete
    fi
  else
    # a binary left from an earlier build would otherwise run in place of this source
    rm -f "$dir/obj/sim"
    echo "FAIL build $build $bench (see $dir/compile.log)"
    tail -n 20 "$dir/compile.log" | sed 's/^/  /'
    return 1
  fi
}
export -f compile
export BUILD_DIR JOBS VERILATOR VERILATOR_SIM_FLAGS EXTRA_FILES SIM_PRUNE
xargs -P "$JOBS" -L 1 bash -c 'compile "$0" "$1"' <"$out/bins.txt"

# run
run_one() {
  local build=$1 bench=$2 name=$3 seed=$4 bin log tag
  bin=$BUILD_DIR/sim/$build/$bench/obj/sim
  tag=${name//\//.}
  log=$OUT/$build.$tag.$seed.log
  if [[ ! -x $bin ]]; then
    echo "no binary: $build $bench did not build" >"$log"
    echo "$build $name $seed nobuild" >"$log.status"
    return 0
  fi
  # shellcheck disable=SC2086
  timeout "$TEST_TIMEOUT" "$bin" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$OUT/coverage/$build.$tag.$seed.dat" \
    $SIM_ARGS </dev/null >"$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -q "^TEST $name PASSED" "$log"; then
    echo "$build $name $seed pass" >"$log.status"
  elif [[ $rc -eq 124 ]]; then
    echo "$build $name $seed timeout" >"$log.status"
  else
    echo "$build $name $seed fail" >"$log.status"
  fi
}
export -f run_one
OUT=$out
export TEST_TIMEOUT SIM_ARGS OUT
rm -f "$out"/*.status "$out/results.txt" "$out/failures.txt"
touch "$out/results.txt" "$out/failures.txt"
xargs -P "$JOBS" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"' <"$out/plan.txt"

# report
passed=0
failed=0
known_failed=0
targets=$BUILD_DIR/targets.txt
[[ $regress -eq 1 ]] && targets=$out/targets.txt
: >"$targets"
is_known() {
  [[ -f $KNOWN ]] && grep -v '^\s*#' "$KNOWN" | awk -v b="$1" -v t="$2" '$1 == b && $2 == t {found = 1} END {exit !found}'
}
while read -r build bench name seed; do
  tag=${name//\//.}
  log=$out/$build.$tag.$seed.log
  result=$(awk '{print $4}' "$log.status" 2>/dev/null || echo missing)
  echo "$build $bench $name $seed $result" >>"$out/results.txt"
  grep '^TARGET ' "$log" 2>/dev/null | sed "s/^TARGET /TARGET $build /" >>"$targets" || true
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    [[ $regress -eq 1 ]] && continue
    if is_known "$build" "$name"; then
      echo "PASS $build $name seed $seed (listed as a known issue, which can now be removed)"
    else
      echo "PASS $build $name seed $seed"
    fi
  elif [[ $regress -eq 1 ]]; then
    failed=$((failed + 1))
    first=$(grep -m 1 -E 'ERROR|Error|%Error|FAIL|Assertion' "$log" 2>/dev/null)
    is_known "$build" "$name" && result="$result, known issue"
    echo "FAIL $build $name seed $seed ($result): ${first:-no error line, see $log}" >>"$out/failures.txt"
  else
    failed=$((failed + 1))
    if is_known "$build" "$name" && [[ $result != nobuild ]]; then
      known_failed=$((known_failed + 1))
      echo "FAIL $build $name seed $seed ($result, known issue)"
    else
      echo "FAIL $build $name seed $seed ($result, see $log)"
    fi
    grep -m 5 -E 'ERROR|Error|%Error|FAIL|Assertion' "$log" 2>/dev/null | sed 's/^/  /'
  fi
done <"$out/plan.txt"

# one line per test with its failing seeds, then each failing run, also kept in summary.txt
if [[ $regress -eq 1 ]]; then
  {
    echo "regress summary: seeds $REGRESS_FIRST to $((REGRESS_FIRST + REGRESS_SEEDS - 1)), $JOBS jobs," \
      "wall time $((SECONDS / 60)) min $((SECONDS % 60)) s"
    awk '{key = $1 " " $3; runs[key]++; good[key] += ($5 == "pass")}
         $5 != "pass" {bad[key] = bad[key] " " $4}
         END {
           for (key in runs)
             printf "  %-36s %3d of %3d passed%s\n", key, good[key], runs[key],
                    (key in bad) ? ", failed seeds" bad[key] : ""
         }' "$out/results.txt" | sort
    cat "$out/failures.txt"
    echo "regress: $passed passed, $failed failed of $((passed + failed)) runs"
  } | tee "$out/summary.txt"
  [[ $failed_setup -eq 0 && $failed -eq 0 && $passed -gt 0 ]]
  exit
fi
if [[ -s $targets ]]; then
  echo "targets (build name value limit):"
  sed 's/^/  /' "$targets"
fi
echo "$passed passed, $failed failed"

if [[ $failed_setup -ne 0 || $((failed - known_failed)) -ne 0 ]]; then
  exit 1
fi
if [[ $((passed + failed)) -eq 0 ]]; then
  echo "no test was run"
  exit 1
fi
exit 0
