#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build. Waivers live in syn/lint_waivers.vlt.
set -u
cd "$(dirname "$0")/.." || exit 2
status=0
for build in "$@"; do
  flist=rtl/sbr_$build.f
  if verilator --lint-only -Wall syn/lint_waivers.vlt -f "$flist" --top-module sbr_top >"build_lint_$build.log" 2>&1; then
    echo "lint verilator $build: clean"
  else
    echo "lint verilator $build: FAILED"
    cat "build_lint_$build.log"
    status=1
  fi
  if slang -f "$flist" --top sbr_top -Weverything -Wno-unused -Wno-implicit-net-port \
    >"build_slang_$build.log" 2>&1; then
    echo "lint slang $build: clean"
  else
    echo "lint slang $build: FAILED"
    cat "build_slang_$build.log"
    status=1
  fi
  rm -f "build_lint_$build.log" "build_slang_$build.log"
done
exit $status
