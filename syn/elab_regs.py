#!/usr/bin/env python3
"""Usage: syn/elab_regs.py NAME BUILD DESIGN.json WAIVERS.tsv [--whole]

With --whole the design is a whole build, so a waiver of that build that matches nothing is
reported.
"""
import json
import re
import sys

FLOPS = {
    "$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce",
    "$dffsr", "$dffsre",
}

KINDS = {
    "hold": "next state is its own output",
    "const": "next state is a constant",
    "undef": "no next state, read as undefined",
}


def local_name(path):
    # instances are named u_*, so the register's own name starts after the last of them
    parts = re.split(r"\.(?![^\[]*\])", path)
    cut = 0
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            cut = index + 1
    return ".".join(parts[:cut]), ".".join(parts[cut:])


def bit_index(wire, position):
    width = len(wire["bits"])
    offset = wire.get("offset", 0)
    return offset + (width - 1 - position if wire.get("upto") else position)


def module_of(src, files):
    path = src.split("|")[0].rsplit(":", 1)[0]
    if path not in files:
        name = None
        try:
            with open(path, encoding="utf-8") as handle:
                match = re.search(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE)
                name = match.group(1) if match else None
        except OSError:
            pass
        files[path] = name
    return files[path]


def ranges(indices):
    indices = sorted(indices)
    spans = []
    start = previous = indices[0]
    for index in indices[1:] + [None]:
        if index is not None and index == previous + 1:
            previous = index
            continue
        spans.append((start, previous))
        if index is not None:
            start = previous = index
    return spans


def bit_text(low, high):
    return f"[{high}]" if low == high else f"[{high}:{low}]"


def parse_bits(text):
    if text == "*":
        return None
    bits = set()
    for part in text.split(","):
        match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", part.strip())
        if not match:
            raise ValueError(f"bad bit range {part}")
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) is not None else high
        bits.update(range(min(low, high), max(low, high) + 1))
    return bits


def read_waivers(path, build):
    waivers = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 5 or not fields[4].strip():
                errors.append(f"{path}:{number}: needs build, module, register, bits and a reason")
                continue
            builds, module, register, bits, reason = fields
            if builds != "*" and build not in builds.split(","):
                continue
            try:
                bit_set = parse_bits(bits)
            except ValueError as error:
                errors.append(f"{path}:{number}: {error}")
                continue
            waivers.append({"line": number, "module": module, "register": register,
                            "bits": bit_set, "reason": reason, "used": False})
    return waivers, errors


def waiver_for(waivers, module, register, bits):
    for waiver in waivers:
        if waiver["module"] != module:
            continue
        if register != waiver["register"] and not register.endswith("." + waiver["register"]):
            continue
        if waiver["bits"] is not None and not set(bits) <= waiver["bits"]:
            continue
        return waiver
    return None


def main():
    args = [arg for arg in sys.argv[1:] if arg != "--whole"]
    if len(args) != 4:
        print(__doc__.strip().splitlines()[0], file=sys.stderr)
        return 2
    name, build, design_path, waiver_path = args
    with open(design_path, encoding="utf-8") as handle:
        design = json.load(handle)
    waivers, errors = read_waivers(waiver_path, build)

    findings = {}
    files = {}
    instance_module = {}
    for top_name, module in design["modules"].items():
        cells = module["cells"]
        names = {}
        for wire_name, wire in module["netnames"].items():
            if wire["hide_name"]:
                continue
            for position, bit in enumerate(wire["bits"]):
                if isinstance(bit, int):
                    names.setdefault(bit, []).append((wire_name, bit_index(wire, position)))

        def record(kind, path, index, module_name):
            prefix, register = local_name(path)
            scopes, _, leaf = register.rpartition(".")
            if scopes:
                register = re.sub(r"\[\d+\]", "[*]", scopes) + "." + leaf
            key = (module_name or "?", register, kind)
            entry = findings.setdefault(key, {"bits": set(), "copies": set()})
            entry["bits"].add(index)
            entry["copies"].add((prefix or top_name, scopes))

        for cell_name, cell in cells.items():
            if cell["type"] not in FLOPS:
                continue
            connections = cell["connections"]
            path = re.sub(r"\[[^\]]*\]$", "", cell_name.replace("$driver$", "", 1))
            module_name = module_of(cell["attributes"].get("src", ""), files)
            instance_module.setdefault(local_name(path)[0], module_name)
            enable = connections.get("EN", [None])[0]
            polarity = "1" if int(str(cell["parameters"].get("EN_POLARITY", "1")), 2) else "0"
            for d_bit, q_bit in zip(connections["D"], connections["Q"]):
                if isinstance(enable, str) and enable != polarity:
                    kind = "hold"
                elif d_bit == q_bit:
                    kind = "hold"
                elif isinstance(d_bit, str) and not isinstance(enable, int):
                    kind = "const"
                else:
                    continue
                choices = names.get(q_bit, [])
                own = [choice for choice in choices if choice[0] == path] or choices
                wire_name, index = own[0] if own else (path, 0)
                record(kind, wire_name, index, module_name)

        # variables that read_slang left without a driver, such as a register written only
        # under reset, are tied to x
        for wire_name, wire in module["netnames"].items():
            if wire["hide_name"] or "x" not in wire["bits"]:
                continue
            prefix = local_name(wire_name)[0]
            module_name = instance_module.get(prefix, top_name if not prefix else None)
            for position, bit in enumerate(wire["bits"]):
                if bit == "x":
                    record("undef", wire_name, bit_index(wire, position), module_name)

    failed = bool(errors)
    waived = 0
    for error in errors:
        print(f"elab {name}: {error}")
    for (module_name, register, kind), entry in sorted(findings.items()):
        copies = sorted(entry["copies"])
        first = ".".join(part for part in copies[0] if part)
        where = f"{len(copies)} cop{'ies' if len(copies) > 1 else 'y'}, first {first}"
        bits = sorted(entry["bits"])
        spans = ",".join(bit_text(low, high) for low, high in reversed(ranges(bits)))
        text = f"{module_name} {register}{spans}: {KINDS[kind]} ({where})"
        waiver = waiver_for(waivers, module_name, register, bits)
        if waiver:
            waiver["used"] = True
            waived += 1
            print(f"elab {name}: waived {text}: {waiver['reason']}")
        else:
            print(f"elab {name}: FAILED {text}")
            failed = True
    if "--whole" in sys.argv:
        for waiver in waivers:
            if not waiver["used"]:
                print(f"elab {name}: unused waiver, {waiver_path} line {waiver['line']}")
    if not failed:
        print(f"elab {name}: registers clean, {waived} waived")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
