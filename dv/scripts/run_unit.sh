#!/usr/bin/env bash
# Build and run one unit test: dv/unit/NAME/tb.f, top module tb.
set -u
name=$1
seed=${2:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build}/unit/$name
mkdir -p "$build"
cd "$root" || exit 2
log=$build/run.log
# unit simulations take seconds, so the C++ is compiled without optimization to keep builds short
cxx_opt=${UNIT_CXX_OPT:--O0}
coverage_build=""
coverage_run=""
# coverage comes from the P = 8 tests, because the wider builds repeat them and their
# instrumented C++ takes over 6 GB to compile
case $name in *_p8 | *_p8_*) cov_dir=${COVERAGE_DIR:-} ;; *) cov_dir="" ;; esac
if [ -n "$cov_dir" ]; then
  coverage_build="--coverage-line --coverage-user"
  coverage_run=+verilator+coverage+file+$COVERAGE_DIR/unit_$name.dat
fi
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 $coverage_build \
  -MAKEFLAGS "OPT_FAST=$cxx_opt OPT_SLOW=$cxx_opt OPT_GLOBAL=$cxx_opt -f $root/dv/unit/dpi/model.mk" \
  -f dv/unit/"$name"/tb.f --top-module tb -Mdir "$build" -j "${BUILD_JOBS:-4}" >"$build/build.log" 2>&1; then
  echo "FAIL $name (build, see $build/build.log)"
  exit 1
fi
# UNIT_PLUSARGS passes run options, for example the long pull-in mode of tr_p64
if ! "$build/Vtb" +verilator+rand+reset+2 +verilator+seed+"$seed" $coverage_run ${UNIT_PLUSARGS:-} >"$log" 2>&1; then
  echo "FAIL $name (run, see $log)"
  exit 1
fi
if ! grep -q "TEST PASSED" "$log"; then
  echo "FAIL $name (no pass line, see $log)"
  exit 1
fi
echo "PASS $name"
