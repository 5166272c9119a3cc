#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build, the builds side by side.
# Waivers, each with its reason, live in syn/lint_waivers.vlt.
set -u
cd "$(dirname "$0")/.." || exit 2
logs=$(mktemp -d)
for build in "$@"; do
  (
    flist=rtl/sbr_$build.f
    if verilator --lint-only -Wall syn/lint_waivers.vlt -f "$flist" --top-module sbr_top \
      >"$logs/$build.verilator" 2>&1; then
      echo "lint verilator $build: clean" >"$logs/$build.result"
    else
      echo "lint verilator $build: FAILED" >"$logs/$build.result"
    fi
    if slang -f "$flist" --top sbr_top >"$logs/$build.slang" 2>&1 &&
      grep -q "0 errors, 0 warnings" "$logs/$build.slang"; then
      echo "lint slang $build: clean" >>"$logs/$build.result"
    else
      echo "lint slang $build: FAILED" >>"$logs/$build.result"
    fi
  ) &
done
wait
status=0
for build in "$@"; do
  cat "$logs/$build.result"
  if grep -q FAILED "$logs/$build.result"; then
    status=1
    grep -E "^%(Warning|Error)" "$logs/$build.verilator" | head -40
    grep -E "warning|error" "$logs/$build.slang" | head -40
  fi
done
rm -rf "$logs"
exit $status
