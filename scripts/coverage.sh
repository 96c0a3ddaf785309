#!/usr/bin/env bash
set -uo pipefail

BUILD_DIR=${BUILD_DIR:-build}
GOAL=${COVERAGE_GOAL:-90}
VERILATOR_COVERAGE=${VERILATOR_COVERAGE:-verilator_coverage}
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

# the test plan, built with coverage and the cover points
rm -rf "$out/data"
mkdir -p "$out/data"
status=0
BUILD_DIR=$out COVERAGE_DIR=$out/data EXTRA_FILES="dv/cover/coverage.vlt $(echo dv/cover/*.sv)" \
  VERILATOR_SIM_FLAGS="$VERILATOR_SIM_FLAGS --coverage-line --coverage-user --output-split-cfuncs 1000 -MAKEFLAGS OPT_SLOW=-O0" \
  scripts/run_tests.sh >"$out/tests.log" 2>&1 || status=1
tail -n 1 "$out/tests.log"
if [[ $status -ne 0 ]]; then
  echo "FAIL coverage: the test run failed (see $out/tests.log)"
fi

shopt -s nullglob
data=("$out"/data/*.dat)
if [[ ${#data[@]} -eq 0 ]]; then
  echo "FAIL coverage: no test wrote coverage data"
  exit 1
fi
"$VERILATOR_COVERAGE" --write "$out/merged.dat" "${data[@]}" || exit 1
"$VERILATOR_COVERAGE" --write-info "$out/merged.info" "$out/merged.dat" || exit 1

python3 scripts/coverage_report.py "$out/merged.info" "$exclusions" "$GOAL" "$PWD" || status=1
python3 scripts/cover_points.py "$out/merged.dat" || status=1
exit $status
