#!/usr/bin/env bash
set -uo pipefail

BUILD_DIR=${BUILD_DIR:-build}
GOAL=${COVERAGE_GOAL:-90}
VERILATOR_COVERAGE=${VERILATOR_COVERAGE:-verilator_coverage}
tests=$BUILD_DIR/test
out=$BUILD_DIR/coverage
exclusions=dv/coverage_exclusions.txt

command -v "$VERILATOR_COVERAGE" >/dev/null || {
  echo "FAIL coverage: $VERILATOR_COVERAGE is not installed"
  exit 1
}
[[ -f $exclusions ]] || {
  echo "FAIL coverage: $exclusions is missing"
  exit 1
}

# an exclusion that no longer matches its lines fails before the test plan can run
python3 scripts/coverage_report.py --anchors "$exclusions" "$PWD" || {
  echo "coverage failed"
  exit 1
}

rm -rf "$out"
mkdir -p "$out"

# the data of the last full make test on this source, or a new run of the test plan
shopt -s nullglob
data=("$tests"/coverage/*.dat)
if [[ ${#data[@]} -eq 0 || $(cat "$tests/scope.txt" 2>/dev/null) != all ||
  $(cat "$tests/source.sha" 2>/dev/null) != "$(scripts/run_tests.sh --source-hash)" ]]; then
  echo "no coverage data from a full make test of this source, so the test plan runs first"
  scripts/run_tests.sh >"$out/tests.log" 2>&1
  tail -n 1 "$out/tests.log"
  data=("$tests"/coverage/*.dat)
fi
if [[ ${#data[@]} -eq 0 ]]; then
  echo "FAIL coverage: no test wrote coverage data"
  exit 1
fi

# tests that left no data count for nothing
while read -r build bench name seed; do
  if [[ ! -f $tests/coverage/$build.${name//\//.}.$seed.dat ]]; then
    echo "COVERAGE no data from $build $name seed $seed ($(awk '{print $4}' \
      "$tests/$build.${name//\//.}.$seed.log.status" 2>/dev/null || echo 'not run'))"
  fi
done <"$tests/plan.txt"
echo "COVERAGE data of ${#data[@]} tests merged"

"$VERILATOR_COVERAGE" --write "$out/merged.dat" "${data[@]}" || exit 1
"$VERILATOR_COVERAGE" --write-info "$out/merged.info" "$out/merged.dat" || exit 1

status=0
python3 scripts/coverage_report.py "$out/merged.info" "$exclusions" "$GOAL" "$PWD" || status=1
python3 scripts/cover_points.py "$out/merged.dat" || status=1
if [[ $status -ne 0 ]]; then
  echo "coverage failed"
fi
exit $status
