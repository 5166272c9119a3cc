#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build. The P = 8 builds run side by side and the
# P = 64 builds one after the other, because each of those takes several GB.
# Waivers, each with its reason, live in syn/lint_waivers.vlt.
set -u
cd "$(dirname "$0")/.." || exit 2
logs=$(mktemp -d)
lint_one() {
  local build=$1
  local flist=rtl/sbr_$build.f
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
}

large=""
for build in "$@"; do
  case $build in
    *_p64) large="$large $build" ;;
    *) lint_one "$build" & ;;
  esac
done
(for build in $large; do lint_one "$build"; done) &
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
