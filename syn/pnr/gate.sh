#!/usr/bin/env bash
# Gate-level checks of a routed unit or piece in Icarus: reset from unknown state and a port test,
# then the piece's own test (dv/gate/test_<piece>.sv) or the unit test where it uses the ports only.
# Usage: syn/pnr/gate.sh UNIT [NETLIST]
set -u
unit=${1:-ctl}
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${BUILD_DIR:-$root/build}/syn/pnr
netlist=${2:-$work/results/asap7/sbr_${unit}_p8/base/6_final.v}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
out=$work/gate_$unit
mkdir -p "$out"

if [ ! -f "$netlist" ]; then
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
      echo "NOT RUN gate_${unit}_unit (no testbench of its own)"
      continue
    fi
    # hierarchical names do not survive synthesis
    if grep -q "dut\." "$tb"; then
      echo "NOT RUN gate_${unit}_unit (the unit testbench reads internal signals of the design)"
      continue
    fi
  fi
  if ! iverilog -g2012 -I "$root/rtl/include" -o "$out/$test.vvp" -s tb "$tb" "$netlist" \
    "$cells"/*RVT*.v "$cells/empty.v" >"$out/$test.build.log" 2>&1; then
    echo "FAIL gate_${unit}_$test (build, see $out/$test.build.log)"
    status=1
    continue
  fi
  vvp -n "$out/$test.vvp" >"$out/$test.log" 2>&1
  if grep -q "TEST PASSED" "$out/$test.log"; then
    echo "PASS gate_${unit}_$test"
  else
    echo "FAIL gate_${unit}_$test (see $out/$test.log)"
    status=1
  fi
done
exit $status
