#!/usr/bin/env bash
set -uo pipefail

BUILD_DIR=${BUILD_DIR:-build}
TABLE=dv/mutants.tsv
JOBS=${JOBS:-2}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-300}
VERILATOR=${VERILATOR:-verilator}
# Every mutant is compiled from its own tree with the flags of the baseline build, and
# the C++ is kept in separate files so that ccache serves every file the fault does not touch.
SIM_FLAGS="--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 1 \
--output-groups 0 --output-split 5000 --x-assign unique --x-initial unique \
-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0"
if command -v ccache >/dev/null; then
  SIM_FLAGS="$SIM_FLAGS -MAKEFLAGS OBJCACHE=ccache"
else
  echo "note: ccache is not installed, so every mutant compiles its whole bench"
fi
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
rm -rf "$work/baseline"
mkdir -p "$work"
export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-1G}
export CCACHE_BASEDIR=$work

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

# build and run one test of one tree; prints pass, fail, timeout, crash or nobuild.
# fail means the simulation reported the fault (the bench's FAILED line, an assertion, the
# cycle watchdog or a settle loop that does not converge); a wall-clock time-out or a
# crash without such a report is no kill.
run_test() {
  local tree=$1 build=$2 name=$3 seed=$4 out=$5 obj=${6:-$5/obj} bench top flist
  bench=${name%%/*}
  if [[ $bench == "$name" ]]; then
    bench=tb
    top=nhn_tb_top
    flist=dv/tb/tb.f
  else
    top=nhn_${bench}_tb
    flist=dv/unit/$bench/$bench.f
  fi
  mkdir -p "$out"
  # shellcheck disable=SC2086
  if [[ ! -x $obj/sim ]] && ! (cd "$tree" && $VERILATOR $SIM_FLAGS -Mdir "$obj" -o sim \
      -f "rtl/nhn_$build.f" -f "$flist" --top-module "$top") >"$out/compile.log" 2>&1; then
    echo nobuild
    return
  fi
  (cd "$tree" && timeout "$MUTANT_TIMEOUT" "$obj/sim" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 </dev/null) >"$out/run.log" 2>&1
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

copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  cp -r "$root/rtl" "$root/dv" "$dest/"
}

mutate_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 tree result
  tree=$work/$id/tree
  copy_tree "$tree"
  if ! python3 -c "$APPLY_PY" "$tree/$file" "$line" "$old" "$new"; then
    result=stale
  else
    read -r build name seed <<<"$test"
    result=$(run_test "$tree" "$build" "$name" "$seed" "$work/$id")
  fi
  echo "$id $result"

  # a mutant's tree and objects take about 300 MB, so only its logs are kept
  if [[ -f $work/$id/compile.log ]]; then
    tail -n 40 "$work/$id/compile.log" >"$work/$id/compile-tail.log"
    rm -f "$work/$id/compile.log"
  fi
  rm -rf "$tree" "$work/$id/obj"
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
export -f run_test copy_tree mutate_one
export work root VERILATOR SIM_FLAGS MUTANT_TIMEOUT

# every named test must pass on the unmutated tree first
start=$SECONDS
cut -f 9 "$work/rows.tsv" | sort -u >"$work/tests.txt"
baseline_ok=1
while read -r build name seed; do
  if [[ $build == "-" || -z ${seed:-} ]]; then
    echo "FAIL mutants: a selected row names no test"
    baseline_ok=0
    continue
  fi
  bench=${name%%/*}
  [[ $bench == "$name" ]] && bench=tb
  result=$(run_test "$root" "$build" "$name" "$seed" "$work/baseline/$build.${name//\//.}.$seed" \
    "$work/baseline/$build.$bench.obj")
  echo "baseline $build $name $seed: $result"
  [[ $result == pass ]] || baseline_ok=0
done <"$work/tests.txt"
if [[ $baseline_ok -ne 1 ]]; then
  echo "FAIL mutants: a catching test does not pass on the unmutated design"
  exit 1
fi

rm -rf "$work"/baseline/*.obj
echo "baselines built and run in $((SECONDS - start)) s"
start=$SECONDS
cut -f 1,2,3,7,8,9 "$work/rows.tsv" |
  while IFS=$'\t' read -r id file line old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 6 -P "$JOBS" bash -c 'mutate_one "$@"' _ >"$work/results.txt"

echo "mutants built and run in $((SECONDS - start)) s"

killed=0
survived=0
waived=0
while IFS=$'\t' read -r id file line unit kind ci old new test waiver; do
  result=$(awk -v id="$id" '$1 == id {print $2}' "$work/results.txt")
  result=${result:-error}
  case $result in
    fail)
      killed=$((killed + 1))
      echo "KILLED   $id $file:$line ($kind) by $test"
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
echo "mutants: $killed killed, $survived survived, $waived waived"
if [[ $waived -gt 2 ]]; then
  echo "FAIL mutants: more than two waivers"
  exit 1
fi
[[ $survived -eq 0 ]]
