#!/usr/bin/env bash
# Gate-level checks of a routed unit or piece in Icarus: reset from unknown state and a port test,
# then the piece's own test (dv/gate/test_<piece>.sv) or the unit test where it uses the ports only.
# Usage: syn/pnr/gate.sh UNIT [NETLIST], where NETLIST rtl runs the same checks on the RTL
set -u
unit=${1:-ctl}
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${BUILD_DIR:-$root/build}/syn/pnr
netlist=${2:-$work/results/asap7/sbr_${unit}_p8/base/6_final.v}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
out=$work/gate_$unit
label=gate_$unit
mkdir -p "$out"

# the unit folder is the first word of the piece name
sources=("$netlist" "$cells"/*RVT*.v "$cells/empty.v")
if [ "$netlist" = rtl ]; then
  folder=$root/rtl/${unit%%_*}
  out=$work/gate_rtl_$unit
  label=gate_rtl_$unit
  mkdir -p "$out"
  sources=("$root"/rtl/common/*.v "$folder"/*.v)
  for piece in "$root/syn/pnr/pieces/sbr_${unit%%_*}_"*.v; do
    [ -f "$piece" ] && sources+=("$piece")
  done
elif [ ! -f "$netlist" ]; then
  echo "FAIL gate_$unit (no netlist $netlist)"
  exit 1
fi

# the netlist has no parameters, so the unit test's parameter override is dropped
if [ -f "$root/dv/gate/test_$unit.sv" ]; then
  cp "$root/dv/gate/test_$unit.sv" "$out/tb_unit.sv"
elif [ -f "$root/dv/unit/${unit}_p8/tb.sv" ]; then
  sed -e "s/sbr_${unit} #(/sbr_${unit}/" -e '/^ *\.P(P)$/d' -e 's/^  ) dut (/  dut (/' \
    "$root/dv/unit/${unit}_p8/tb.sv" >"$out/tb_unit.sv"
else
  rm -f "$out/tb_unit.sv"
fi

status=0
for test in reset unit; do
  if [ $test = reset ]; then
    tb=$root/dv/gate/reset_$unit.sv
  else
    tb=$out/tb_unit.sv
    if [ ! -f "$tb" ]; then
      echo "NOT RUN ${label}_unit (no testbench of its own)"
      continue
    fi
    # hierarchical names do not survive synthesis
    if grep -q "dut\." "$tb"; then
      echo "NOT RUN ${label}_unit (the unit testbench reads internal signals of the design)"
      continue
    fi
  fi
  if ! iverilog -g2012 -I "$root/rtl/include" -I "$root/rtl/common" -I "$root/rtl/${unit%%_*}" \
    -o "$out/$test.vvp" -s tb "$tb" "${sources[@]}" >"$out/$test.build.log" 2>&1; then
    echo "FAIL ${label}_$test (build, see $out/$test.build.log)"
    status=1
    continue
  fi
  vvp -n "$out/$test.vvp" >"$out/$test.log" 2>&1
  if grep -q "TEST PASSED" "$out/$test.log"; then
    echo "PASS ${label}_$test"
  else
    echo "FAIL ${label}_$test (see $out/$test.log)"
    status=1
  fi
done
exit $status
