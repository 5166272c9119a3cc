#!/usr/bin/env bash
# Yosys (read_slang) reads each shipped build and fails on a latch, a combinational
# loop, an undriven net or a multiply driven net. The P = 8 builds are checked flat,
# so loops through module ports are seen. The P = 64 builds are checked module by
# module, because flattening them takes over 12 GB; their structure differs from
# P = 8 only in generate counts.
set -u
cd "$(dirname "$0")/.." || exit 2
export TMPDIR=/tmp
status=0
for build in "$@"; do
  flist=rtl/sbr_$build.f
  log=$(mktemp)
  flatten=flatten
  case $build in *_p64) flatten="" ;; esac
  yosys -q -l "$log" -p "
    read_slang -f $flist --top sbr_top
    hierarchy -top sbr_top
    proc
    $flatten
    opt_clean
    select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
    check -assert
  " >/dev/null 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then
    echo "elab $build: clean"
  else
    echo "elab $build: FAILED"
    grep -iE 'warning|error|found|latch|loop|driver' "$log" | head -40
    status=1
  fi
  rm -f "$log"
done
exit $status
