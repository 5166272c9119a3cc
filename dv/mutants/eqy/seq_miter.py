#!/usr/bin/env python3
"""Writes the miter of modules gold and gate for a reset-value mutant.

Arguments: the yosys JSON of the original module (ports only), the JSON of the same module
with every flip-flop exposed as an output, and the mutant's .seq file.

Both copies share every input and power up in one common state (every flip-flop equal but
those on the differ line, which the first cycle of reset sets).
Reset is low in the first cycle and free after it. In every cycle the outputs must agree,
every flip-flop must agree except those named on the differ line, and every invariant line
must hold. An invariant names flip-flops as gold.NAME and gate.NAME."""
import json
import re
import sys


def ports_of(path):
    design = json.load(open(path))
    (module,) = design["modules"].values()
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def wire(side, name):
    return side + "_" + re.sub(r"[^A-Za-z0-9_]", "_", name)


plain = ports_of(sys.argv[1])
exposed = ports_of(sys.argv[2])
spec = [line.split(None, 1) for line in open(sys.argv[3]) if line.strip() and not line.startswith("#")]
reset = next(rest.strip() for key, rest in spec if key == "reset")
differ = [name for key, rest in spec if key == "differ" for name in rest.split()]
invariants = [rest.strip() for key, rest in spec if key == "invariant"]

inputs = [(n, w) for n, d, w in plain if d == "input"]
outputs = [(n, w) for n, d, w in plain if d == "output"]
output_names = {n for n, _ in outputs}
flops = [(n, w) for n, d, w in exposed if d == "output" and n not in output_names]
flop_names = {n for n, _ in flops}
for name in differ:
    if name not in flop_names:
        sys.exit(f"differ: no flip-flop {name}")

lines = ["module miter ("]
lines.append(",\n".join(f"    input [{w - 1}:0] {n}" for n, w in inputs))
lines.append(");")
for side in ("gold", "gate"):
    for n, w in outputs + flops:
        lines.append(f"  wire [{w - 1}:0] {wire(side, n)};")
    conns = [f"      .{n}({n})" for n, _ in inputs]
    conns += [f"      .\\{n} ({wire(side, n)})" for n, _ in outputs + flops]
    lines.append(f"  {side} u_{side} (")
    lines.append(",\n".join(conns))
    lines.append("  );")

lines.append("  reg first = 1'b1;")
lines.append("  always @(posedge clk) first <= 1'b0;")
lines.append("  always @(*) begin")
lines.append("    if (first) begin")
lines.append(f"      assume (!{reset});")
for n, _ in flops:
    if n in differ:
        continue
    lines.append(f"      assume ({wire('gold', n)} == {wire('gate', n)});")
lines.append("    end")
for n, _ in outputs:
    lines.append(f"    assert ({wire('gold', n)} == {wire('gate', n)});")
for n, _ in flops:
    if n not in differ:
        lines.append(f"    assert ({wire('gold', n)} == {wire('gate', n)});")
for text in invariants:
    text = re.sub(r"\b(gold|gate)\.([A-Za-z_][A-Za-z0-9_.\[\]]*)", lambda m: wire(m.group(1), m.group(2)), text)
    lines.append(f"    assert ({text});")
lines.append("  end")
lines.append("endmodule")
print("\n".join(lines))
