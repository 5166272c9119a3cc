#!/usr/bin/env bash
# Yosys (read_slang) reads each shipped build and fails on a latch, a combinational
# loop, an undriven net or a multiply driven net. The P = 8 builds are checked flat,
# so loops through module ports are seen. The P = 64 builds are checked without
# flattening and one unit at a time, the top with every unit as a black box, because
# reading a whole P = 64 build takes over 13 GB. Their structure differs from P = 8
# only in generate counts. SBR_UNITS="fe top" limits the P = 64 checks to the named
# units and the top.
#
# The same read also fails on a register bit that never changes, unless
# syn/elab_waivers.tsv gives the reason (syn/elab_regs.py). read_slang ties a variable
# with no next state, such as a register written only under reset, to x, so the check
# lists the x-driven variables that logic reads before opt_clean, and the flip-flops whose
# next state is their own output or a constant after it, once dead flops are gone.
set -u
cd "$(dirname "$0")/.." || exit 2
export TMPDIR=/tmp
units_metro="fe cdc cdg tr eq eqa foe cpr fs dmap ctl"
units_campus="fe tr eq eqa foe cpr fs dmap ctl"
flop_types='t:$dff t:$dffe t:$adff t:$adffe t:$aldff t:$aldffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre'

# one elaboration of $top, checked
check() {
  local name=$1 top=$2 flatten=$3 whole=$4
  shift 4
  local log design rc
  log=$(mktemp)
  design=$(mktemp --suffix=.json)
  yosys -q -l "$log" -p "
    read_slang -f $flist --top $top $*
    hierarchy -top $top
    proc
    select -set constant t:\$buf t:\$buf %ci1:+[A] w:* %i %co1:+[A] t:\$buf %i %d %co1:+[Y] w:* %i
    select -set undefined @constant %co1 c:* %i %ci1 @constant %i o:* @constant %i %u
    $flatten
    opt_expr -mux_undef
    opt_clean
    select -set flops $flop_types
    select @flops @flops %co1:+[Q] w:* %i @undefined
    write_json -selected $design
    select -clear
    select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
    check -assert
  " >/dev/null 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then
    echo "elab $name: nets clean"
  else
    echo "elab $name: nets FAILED"
    grep -iE 'warning|error|found|latch|loop|driver' "$log" | head -40
  fi
  if [ -s "$design" ]; then
    python3 syn/elab_regs.py "$name" "$build" "$design" syn/elab_waivers.tsv $whole || rc=1
  else
    echo "elab $name: FAILED, no design written for the register check"
    rc=1
  fi
  rm -f "$log" "$design"
  return $rc
}

elab_build() {
  local build=$1
  local flist=rtl/sbr_$build.f
  local status=0 units unit ntaps blackboxes selected
  case $build in
    *_p64)
      case $build in
        metro_*) units=$units_metro ;;
        *) units=$units_campus ;;
      esac
      ntaps=$(sed -n 's/^-GVARIANT=1$/31/p' "$flist")
      blackboxes=""
      selected=" ${SBR_UNITS:-$units top} "
      for unit in $units; do
        blackboxes="$blackboxes --blackboxed-module sbr_$unit"
        case $selected in
          *" $unit "*) check "$build sbr_$unit" "sbr_$unit" "" "" -G NTAPS="${ntaps:-15}" || status=1 ;;
        esac
      done
      case $selected in
        *" top "*) check "$build sbr_top" sbr_top "" "" $blackboxes || status=1 ;;
      esac
      ;;
    *)
      check "$build" sbr_top flatten --whole || status=1
      ;;
  esac
  return $status
}

# The P = 8 builds run side by side (about 3 GB each), then the P = 64 builds one after the other.
logs=$(mktemp -d)
trap 'rm -rf "$logs"' EXIT
large=""
for build in "$@"; do
  case $build in
    *_p64) large="$large $build" ;;
    *) (elab_build "$build" >"$logs/$build.out" 2>&1; echo $? >"$logs/$build.rc") & ;;
  esac
done
wait
for build in $large; do
  elab_build "$build" >"$logs/$build.out" 2>&1
  echo $? >"$logs/$build.rc"
done

status=0
for build in "$@"; do
  cat "$logs/$build.out"
  if [ "$(cat "$logs/$build.rc" 2>/dev/null)" != 0 ]; then
    [ -s "$logs/$build.out" ] || echo "elab $build: FAILED (no result)"
    status=1
  fi
done
exit $status
