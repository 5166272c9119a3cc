#!/bin/bash
# Builds the closed loop of the receiver and control models (dv/model/tests/closed_loop.cpp) and
# runs it. With "sweep FIRST LAST" it runs the campus DGD channel of tests/cases/campus_full.txt
# at +-1,000 ps/nm for seeds FIRST to LAST, JOBS at a time, and counts the runs that reach TRACK
# by cycle 32,000; otherwise the arguments go to one run.
set -e
cd "$(dirname "$0")/../.."
out=${MODEL_BUILD_DIR:-${BUILD_DIR:-build}/model}
mkdir -p "$out"
g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/top -o "$out/closed_loop" dv/model/*.cpp dv/model/tests/closed_loop.cpp \
  dv/top/channel/channel.cpp dv/top/channel/frame.cpp dv/top/channel/fft.cpp
if [ "${1:-}" != sweep ]; then
  exec "$out/closed_loop" "$@"
fi
for seed in $(seq "$2" "$3"); do
  for cd in 1000 -1000; do echo "$cd $seed"; done
done | xargs -P "${JOBS:-4}" -n 2 sh -c '"$0" 1 "$1" "$2" 81.4 40000 1' "$out/closed_loop" | sort -k4,4n -k6,6n | tee "$out/closed_loop_sweep.txt"
awk '/TRACK at/ && $NF < 32000 { n++ } END { printf "%d of %d runs in TRACK by cycle 32000\n", n, NR }' "$out/closed_loop_sweep.txt"
