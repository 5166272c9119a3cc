#!/usr/bin/env bash
# Pull-in sweep of the timing model at 7.3 dB over the seeds of tests/cases/tr_pullin_seeds.txt, at P = 64 unless TR_PULLIN_P is set.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
build=${BUILD_DIR:-$root/build}/tr_pullin
mkdir -p "$build"
if ! g++ -std=c++17 -O2 -Wall -Wextra -o "$build/pullin_sweep" dv/unit/tr_p64/pullin_sweep.cpp dv/model/tr.cpp \
  dv/model/common.cpp dv/unit/tr_p8/tr_source.cpp >"$build/build.log" 2>&1; then
  echo "FAIL tr_pullin_sweep (build, see $build/build.log)"
  exit 1
fi
"$build/pullin_sweep" tests/cases/tr_pullin_seeds.txt "${TR_PULLIN_P:-64}" 7.3 65536 "${JOBS:-2}" >"$build/run.log" 2>&1
status=$?
tail -3 "$build/run.log"
exit $status
