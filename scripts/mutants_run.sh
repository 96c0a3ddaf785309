#!/usr/bin/env bash
set -uo pipefail

BUILD_DIR=${BUILD_DIR:-build}
TABLE=dv/mutants.tsv
JOBS=${JOBS:-2}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-300}
VERILATOR=${VERILATOR:-verilator}
VERILATOR_SIM_FLAGS=${VERILATOR_SIM_FLAGS:---binary --timing --assert -Wno-fatal -Wno-lint -Wno-style}
EXTRA_FILES=${EXTRA_FILES:-}
ci_only=0
ids=()
for arg in "$@"; do
  case $arg in
    --ci) ci_only=1 ;;
    *) ids+=("$arg") ;;
  esac
done

if [[ ! -f $TABLE ]]; then
  echo "FAIL mutants: $TABLE has not been drawn (scripts/mutants_draw.py)"
  exit 1
fi
root=$(pwd)
case $BUILD_DIR in
  /*) work=$BUILD_DIR/mutants ;;
  *) work=$root/$BUILD_DIR/mutants ;;
esac
tests=$BUILD_DIR/test
rm -rf "$work"
mkdir -p "$work"

# Each mutant is built with the test step's flags, several mutants at a time, so ccache
# serves every C++ file that the fault leaves unchanged. Each build may still run JOBS
# compile jobs, because a fault that changes the model class (a new combinational loop adds
# scheduler triggers) compiles the whole bench, while the other mutants need few cores.
SIM_FLAGS="$VERILATOR_SIM_FLAGS -j $JOBS"
if ! grep -q 'OBJCACHE=ccache' <<<"$SIM_FLAGS"; then
  echo "note: the benches are not built under ccache, so every mutant compiles its whole bench"
fi

# rows to run
awk -F '\t' -v ci="$ci_only" 'NR > 1 && (ci == 0 || $6 == "yes")' "$TABLE" >"$work/rows.tsv"
if [[ ${#ids[@]} -gt 0 ]]; then
  pattern=$(printf '^%s\t|' "${ids[@]}")
  grep -E "${pattern%|}" "$work/rows.tsv" >"$work/rows.sel" || true
  mv "$work/rows.sel" "$work/rows.tsv"
fi
if [[ ! -s $work/rows.tsv ]]; then
  echo "FAIL mutants: no rows selected from $TABLE"
  exit 1
fi

# every catching test must have passed unmutated in the last make test, on this source
if [[ ! -f $tests/source.sha ]] ||
  [[ $(cat "$tests/source.sha") != "$(scripts/run_tests.sh --source-hash)" ]]; then
  echo "FAIL mutants: no make test result for the current source and flags (run make test first)"
  exit 1
fi
cut -f 9 "$work/rows.tsv" | sort -u >"$work/tests.txt"
baseline_ok=1
while read -r build name seed; do
  if [[ $build == "-" || -z ${seed:-} ]]; then
    echo "FAIL mutants: a selected row names no test"
    baseline_ok=0
    continue
  fi
  status=$tests/$build.${name//\//.}.$seed.log.status
  result=$(awk '{print $4}' "$status" 2>/dev/null)
  echo "baseline $build $name $seed: ${result:-not run by make test}"
  [[ $result == pass ]] || baseline_ok=0
done <"$work/tests.txt"
if [[ $baseline_ok -ne 1 ]]; then
  echo "FAIL mutants: a catching test did not pass on the unmutated design"
  exit 1
fi

# build and run one test of one tree; prints pass, fail, timeout, crash or nobuild.
# fail means the simulation reported the fault (the bench's FAILED line, an assertion, the
# cycle watchdog or a settle loop that does not converge); a wall-clock time-out or a
# crash without such a report is no kill.
run_test() {
  local tree=$1 build=$2 name=$3 seed=$4 out=$5 bench top flist
  bench=${name%%/*}
  if [[ $bench == "$name" ]]; then
    top=nhn_tb_top
    flist=dv/tb/tb.f
  else
    top=nhn_${bench}_tb
    flist=dv/unit/$bench/$bench.f
  fi
  mkdir -p "$out"
  # shellcheck disable=SC2086
  if ! (cd "$tree" && $VERILATOR $SIM_FLAGS -Mdir "$out/obj" -o sim \
    -f "rtl/nhn_$build.f" -f "$flist" $EXTRA_FILES --top-module "$top") >"$out/compile.log" 2>&1; then
    echo nobuild
    return
  fi
  (cd "$tree" && timeout "$MUTANT_TIMEOUT" "$out/obj/sim" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+coverage+file+"$out/coverage.dat" \
    </dev/null) >"$out/run.log" 2>&1
  local rc=$?
  if [[ $rc -eq 124 ]]; then
    echo timeout
  elif [[ $rc -eq 0 ]] && grep -q "^TEST $name PASSED" "$out/run.log"; then
    echo pass
  elif grep -qE "^TEST $name FAILED|%(Error|Fatal)" "$out/run.log"; then
    echo fail
  else
    echo crash
  fi
}

mutate_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 tree result start=$SECONDS
  tree=$work/$id/tree
  mkdir -p "$tree"
  cp -r "$root/rtl" "$root/dv" "$tree/"
  if ! python3 -c "$APPLY_PY" "$tree/$file" "$line" "$old" "$new"; then
    result=stale
  else
    read -r build name seed <<<"$test"
    result=$(run_test "$tree" "$build" "$name" "$seed" "$work/$id")
  fi
  echo "$id $result $((SECONDS - start))"

  # a mutant's tree and objects take up to 300 MB, so only its logs are kept
  if [[ -f $work/$id/compile.log ]]; then
    tail -n 40 "$work/$id/compile.log" >"$work/$id/compile-tail.log"
  fi
  rm -rf "$tree" "$work/$id/obj" "$work/$id/compile.log" "$work/$id/coverage.dat"
}
APPLY_PY='
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[number - 1]
if text.split("//")[0].strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
indent = text[: len(text) - len(text.lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
'
export APPLY_PY
export -f run_test mutate_one
export work root VERILATOR SIM_FLAGS EXTRA_FILES MUTANT_TIMEOUT

start=$SECONDS
cut -f 1,2,3,7,8,9 "$work/rows.tsv" |
  while IFS=$'\t' read -r id file line old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 6 -P "$JOBS" bash -c 'mutate_one "$@"' _ >"$work/results.txt"
echo "mutants built and run in $((SECONDS - start)) s"

if grep -lqs 'No space left on device' "$work"/*/compile-tail.log "$work"/*/run.log; then
  echo "FAIL mutants: the disk filled up while the mutants were built"
fi

killed=0
survived=0
waived=0
stale=0
while IFS=$'\t' read -r id file line unit kind ci old new test waiver; do
  read -r result seconds < <(awk -v id="$id" '$1 == id {print $2, $3}' "$work/results.txt")
  result=${result:-error}
  case $result in
    fail)
      killed=$((killed + 1))
      echo "KILLED   $id $file:$line ($kind) by $test in ${seconds} s"
      ;;
    stale)
      stale=$((stale + 1))
      echo "STALE    $id $file:$line no longer reads: $old"
      ;;
    *)
      if [[ $waiver != "-" && -n $waiver ]]; then
        waived=$((waived + 1))
        echo "WAIVED   $id $file:$line ($result): $waiver"
      else
        survived=$((survived + 1))
        echo "SURVIVED $id $file:$line ($result) $old -> $new"
      fi
      ;;
  esac
done <"$work/rows.tsv"
echo "mutants: $killed killed, $survived survived, $waived waived, $stale stale"
if [[ $waived -gt 2 ]]; then
  echo "FAIL mutants: more than two waivers"
  exit 1
fi
[[ $survived -eq 0 && $stale -eq 0 ]]
