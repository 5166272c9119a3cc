#!/bin/bash
# Builds the closed loop of the receiver and control models (dv/model/tests/closed_loop.cpp) and
# runs it. With "sweep FIRST LAST [P] [DGD_PS]" it runs the campus DGD channel of
# tests/cases/campus_full.txt (81.4 ps unless DGD_PS is given) at +-1,000 ps/nm for seeds FIRST to
# LAST at P symbols per cycle (8 unless given), JOBS at a time, and counts the runs that reach
# TRACK within 2^18 symbols (cycle 32,000 at P = 8). With "level FIRST LAST" it runs the metro
# build at P = 8 without dispersion and with a random static rotation, DP-QPSK at 25 dB and
# DP-16QAM at 27 dB, at ADC levels of 24 to 48 codes RMS for seeds FIRST to LAST, and counts the
# runs with a first frame within 2^18 symbols. With "rotation FIRST LAST" it runs the metro build at
# P = 64 on each static channel of tests/cases/closed_loop_rotation.txt for seeds FIRST to LAST and
# gives per run the kicks, the frequency estimate at the first CPR entry and the first frame, and per
# channel the runs with a first frame within 2^18 symbols. With "static FIRST LAST" it runs the metro
# build at P = 64 on the channel of the harness acquisition test with +random_static=1 for seeds FIRST
# to LAST, DP-QPSK at 25 dB and DP-16QAM at 27 dB, at the ADC levels of LEVELS (24, 32 and 48 codes
# RMS unless given), and counts the runs with a first frame within 2^18 symbols. With "awgn FIRST LAST MOD ESN0_DB
# [FRAMES] [P] [VARIANT] [FE_CFG]" it runs the channel of the harness AWGN tests for seeds FIRST to LAST and
# prints the BER of each run and of each frame position over FRAMES frames (16 unless given).
# Otherwise the arguments go to one run.
set -e
cd "$(dirname "$0")/../.."
out=${MODEL_BUILD_DIR:-${BUILD_DIR:-build}/model}
mkdir -p "$out"
if [ "${1:-}" = awgn ]; then
  shift
  g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/top -o "$out/awgn_frames" dv/model/*.cpp \
    dv/model/tests/awgn_frames.cpp dv/top/ber.cpp dv/top/llr_sink.cpp \
    dv/top/channel/channel.cpp dv/top/channel/frame.cpp dv/top/channel/fft.cpp
  exec "$out/awgn_frames" "$@"
fi
g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/top -o "$out/closed_loop" dv/model/*.cpp dv/model/tests/closed_loop.cpp \
  dv/top/channel/channel.cpp dv/top/channel/frame.cpp dv/top/channel/fft.cpp
# DP-QPSK at 25 dB and DP-16QAM at 27 dB for seeds FIRST to LAST at each ADC level, then the runs
# with a first frame within 2^18 symbols
level_sweep() {
  local name=$1 p=$2 cycles=$3 quiet=$4 rotation=$5 levels=$6 jobs=$7 first=$8 last=$9
  for level in $levels; do
    for seed in $(seq "$first" "$last"); do
      echo "0 25 $level $seed"
      echo "1 27 $level $seed"
    done
  done | xargs -P "$jobs" -n 4 sh -c \
    "echo \"mod \$1 level \$3 \$(\"\$0\" 0 0 \"\$4\" 0 $cycles $quiet $p \"\$1\" \"\$2\" \"\$3\" $rotation)\"" \
    "$out/closed_loop" |
    sort -k2,2n -k4,4n -k10,10n | tee "$out/closed_loop_$name.txt"
  awk -v p="$p" '{ key = "mod " $2 " level " $4; n[key]++ }
    /first frame at cycle/ && $NF * p <= 262144 { ok[key]++ }
    END { for (k in n) printf "%s: %d of %d with a first frame within 2^18 symbols\n", k, ok[k] + 0, n[k] }' \
    "$out/closed_loop_$name.txt" | sort -k2,2n -k4,4n
}
if [ "${1:-}" = level ]; then
  level_sweep level 8 45000 1 1 "${LEVELS:-24 28 32 36 38 40 42 45 48}" "${JOBS:-4}" "$2" "$3"
  exit 0
fi
if [ "${1:-}" = static ]; then
  level_sweep static 64 5500 1 2 "${LEVELS:-24 32 48}" "${JOBS:-2}" "$2" "$3"
  exit 0
fi
if [ "${1:-}" = rotation ]; then
  grep -v '^#' tests/cases/closed_loop_rotation.txt | while read -r name mod esn0 t a b timing carrier; do
    for seed in $(seq "$2" "$3"); do
      echo "$name $seed $mod $esn0 $t $a $b $timing $carrier"
    done
  done | xargs -P "${JOBS:-2}" -n 9 sh -c \
    'echo "$1 $("$0" 0 0 "$2" 0 6000 1 64 "$3" "$4" 32 0 "$5" "$6" "$7" "$8" "$9")"' "$out/closed_loop" |
    sort -k1,1 -k7,7n | tee "$out/closed_loop_rotation.txt"
  awk '{ n[$1]++ } $NF * 64 <= 262144 { ok[$1]++ }
    END { for (k in n) printf "%s: %d of %d with a first frame within 2^18 symbols\n", k, ok[k] + 0, n[k] }' \
    "$out/closed_loop_rotation.txt" | sort
  exit 0
fi
if [ "${1:-}" != sweep ]; then
  exec "$out/closed_loop" "$@"
fi
p=${4:-8}
dgd=${5:-81.4}
limit=$((p == 8 ? 32000 : 262144 / p))
cycles=$((limit * 5 / 4))
for seed in $(seq "$2" "$3"); do
  for cd in 1000 -1000; do echo "$cd $seed"; done
done | xargs -P "${JOBS:-4}" -n 2 sh -c '"$0" 1 "$4" "$5" "$1" "$2" 1 "$3"' "$out/closed_loop" "$dgd" "$cycles" "$p" |
  sort -k4,4n -k6,6n | tee "$out/closed_loop_sweep.txt"
awk -v limit="$limit" '/TRACK at/ && $NF < limit { n++ } END { printf "%d of %d runs in TRACK by cycle %d\n", n, NR, limit }' \
  "$out/closed_loop_sweep.txt"
