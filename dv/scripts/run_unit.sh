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
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
  -f dv/unit/"$name"/tb.f --top-module tb -Mdir "$build" -j 4 >"$build/build.log" 2>&1; then
  echo "FAIL $name (build, see $build/build.log)"
  exit 1
fi
if ! "$build/Vtb" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1; then
  echo "FAIL $name (run, see $log)"
  exit 1
fi
if ! grep -q "TEST PASSED" "$log"; then
  echo "FAIL $name (no pass line, see $log)"
  exit 1
fi
echo "PASS $name"
