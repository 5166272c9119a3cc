#!/usr/bin/env bash
# usage: syn/synth.sh BUILD... (metro_p64, campus_p8, ...), SBR_UNITS="tr fe" limits the units
# and SBR_TOP=sbr_cpr_slip takes one module of the single unit named as the top, with
# SBR_PARAMS="INVERSE=1 OUTW=8" setting its parameters.
# SBR_JOBS=4 synthesizes and times up to four classes at once, and SBR_STEPS=elab,
# SBR_STEPS=synth or SBR_STEPS=time runs only the classes, only the netlists or only the
# timing of a unit. SBR_CLASSES="sbr_tr_lag ..." synthesizes only the named classes, so
# that the large ones can be run apart. SBR_MODELS="sbr_cdc_xform" reads the named modules as
# black boxes and times each instance with the finished one-module run (SBR_TOP) of its parameters
set -u
cd "$(dirname "$0")/.." || exit 2
export TMPDIR=/tmp
out=${SBR_SYN_DIR:-build/syn}
period=2083
jobs=${SBR_JOBS:-1}
steps=${SBR_STEPS:-synth time}
mkdir -p "$out/lib"

# slow corner, regular threshold
platform=$FLOW_HOME/platforms/asap7/lib/NLDM
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  [ -f "$out/lib/$name.lib" ] || gzip -dc "$platform/asap7sc7p5t_$name.lib.gz" >"$out/lib/$name.lib"
done
cp -f "$platform/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"
seq_lib=$out/lib/SEQ_RVT_SS_nldm_220123.lib
abc_libs=""
for lib in "$out"/lib/*.lib; do
  abc_libs="$abc_libs -liberty $lib"
done

# abc sizes and buffers against this driver and load
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.9\n' >"$out/lib/abc.constr"

# same cells as the layout flow leaves out
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

units_metro="fe cdc cdg tr eq eqa foe cpr fs dmap ctl"
units_campus="fe tr eq eqa foe cpr fs dmap ctl"

# one class per distinct module body: instances of the same module with the same
# parameters and children share one netlist and one timing model
dedup() {
  python3 - "$1" "$2" "$3" "$4" <<'PY'
import hashlib
import os
import re
import sys

source, target, listing, folder = sys.argv[1:5]
modules = {}
names = []
header = []
current = None
attributes = []
for line in open(source):
    if current is None:
        if line.startswith("module "):
            current = line.split()[1]
            names.append(current)
            modules[current] = {"attr": attributes, "body": []}
            attributes = []
        elif line.startswith("attribute "):
            attributes.append(line)
        elif not modules:
            header.append(line)
    elif line == "end\n":
        current = None
    else:
        modules[current]["body"].append(line)

for name in names:
    body = modules[name]["body"]
    modules[name]["children"] = [
        line.split()[1] for line in body if line.startswith("  cell ") and line.split()[1] in modules
    ]

auto_name = re.compile(r"\$[^\s]+")
canonical = {}
classes = {}
order = []


def visit(name):
    if name in canonical:
        return
    for child in modules[name]["children"]:
        visit(child)
    text = []
    for line in modules[name]["body"]:
        fields = line.split()
        if line.startswith("  cell ") and fields[1] in canonical:
            line = "  cell %s %s\n" % (canonical[fields[1]], fields[2])
        text.append(line)
    seen = {}
    key = auto_name.sub(lambda m: "$%d" % seen.setdefault(m.group(0), len(seen)), "".join(text))
    digest = hashlib.sha1(key.encode()).hexdigest()
    base = name.lstrip("\\").split("$")[0]
    group = classes.setdefault(base, {})
    if digest not in group:
        suffix = "_v%d" % len(group) if group else ""
        group[digest] = {
            "name": "\\" + base + suffix,
            "text": text,
            "source": name,
            "count": 0,
            "children": [canonical[c] for c in modules[name]["children"]],
        }
        order.append(group[digest])
    group[digest]["count"] += 1
    canonical[name] = group[digest]["name"]


top = [n for n in names if any("\\top" in a for a in modules[n]["attr"])][0]
visit(top)
with open(target, "w") as rtlil, open(listing, "w") as table:
    rtlil.writelines(header)
    for entry in order:
        rtlil.writelines(modules[entry["source"]]["attr"])
        rtlil.write("module %s\n" % entry["name"])
        rtlil.writelines(entry["text"])
        rtlil.write("end\n")
        counts = {}
        for child in entry["children"]:
            counts[child.lstrip("\\")] = counts.get(child.lstrip("\\"), 0) + 1
        table.write(
            "%s %d %s\n"
            % (entry["name"].lstrip("\\"), entry["count"], " ".join("%s:%d" % kv for kv in counts.items()))
        )

# one file per class, each child declared by its ports only
ports = re.compile(r"  wire .*\b(input|output|inout) ")
by_name = {entry["name"]: entry for entry in order}
os.makedirs(folder, exist_ok=True)
for entry in order:
    with open(os.path.join(folder, entry["name"].lstrip("\\") + ".il"), "w") as rtlil:
        rtlil.writelines(header)
        for child in sorted(set(entry["children"])):
            rtlil.write("attribute \\blackbox 1\nmodule %s\n" % child)
            rtlil.writelines(line for line in by_name[child]["text"] if ports.match(line))
            rtlil.write("end\n")
        rtlil.writelines(a for a in modules[entry["source"]]["attr"] if "\\top" not in a)
        rtlil.write("module %s\n" % entry["name"])
        rtlil.writelines(entry["text"])
        rtlil.write("end\n")
PY
}

# each instance of a module of $SBR_MODELS becomes a black box named after the finished
# one-module run with its parameters. That run's key lists the parameters that differ from the
# module's defaults, in the order of its header, as SBR_PARAMS must give them
attach_models() {
  python3 - "$1" "$2" "$out" "rtl/$unit" "$p" "$ntaps" "$variant" "$SBR_MODELS" <<'PY'
import os
import re
import sys

source, listing, out, folder, p, ntaps, variant, names = sys.argv[1:9]
models = names.split()
ports = re.compile(r"  wire .*\b(input|output|inout) ")


def value(text):
    text = text.strip()
    sized = re.fullmatch(r"\d*'s?([dbh])([0-9a-fA-F_]+)", text)
    if sized:
        return int(sized.group(2).replace("_", ""), {"d": 10, "b": 2, "h": 16}[sized.group(1)])
    bits = re.fullmatch(r"\d+'([01]+)", text)
    if bits:
        return int(bits.group(1), 2)
    return int(text)


info = {}
for module in models:
    text = open(os.path.join(folder, module + ".v")).read()
    head = text[text.index("module " + module) + len("module " + module) :]
    head = head[: head.index(") (")] if head.lstrip().startswith("#(") else ""
    defaults = [
        (match.group(1), value(match.group(2)))
        for match in re.finditer(r"parameter\s+(?:signed\s*)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^,\s]+)", head)
    ]
    info[module] = {"defaults": defaults, "ntaps": "parameter NTAPS" in text, "variant": "parameter VARIANT" in text}


def model_key(module, given):
    key = "%s_p%s" % (module[len("sbr_") :], p)
    if info[module]["ntaps"]:
        key += "_n" + ntaps
    if info[module]["variant"]:
        key += "_v" + variant
    for name, default in info[module]["defaults"]:
        if name not in ("P", "NTAPS", "VARIANT") and name in given and given[name] != default:
            key += "_%s%d" % (name.lower(), given[name])
    return key


lines = open(source).readlines()
result = []
attributes = []
used = {}
index = 0
while index < len(lines):
    line = lines[index]
    fields = line.split()
    index += 1
    if line.startswith("attribute "):
        attributes.append(line)
        continue
    if line.startswith("module ") and fields[1].lstrip("\\") in models:
        # drop the black box that read_slang wrote with default port widths
        while lines[index] != "end\n":
            index += 1
        index += 1
        attributes = []
        continue
    result.extend(attributes)
    attributes = []
    if line.startswith("  cell ") and fields[1].lstrip("\\") in models:
        module = fields[1].lstrip("\\")
        given = {}
        while lines[index].startswith("    parameter "):
            parts = lines[index].split(None, 2)
            given[parts[1].lstrip("\\")] = value(parts[2])
            index += 1
        key = model_key(module, given)
        if not os.path.exists(os.path.join(out, key, "done")):
            sys.exit("%s: no finished run %s" % (fields[2], key))
        used["sbr_" + key] = (key, module)
        line = "  cell \\sbr_%s %s\n" % (key, fields[2])
    result.append(line)

with open(listing, "w") as table:
    for name, (key, module) in sorted(used.items()):
        table.write("%s %s %s\n" % (name, key, module))
        result.append("attribute \\blackbox 1\nmodule \\%s\n" % name)
        inside = False
        for line in open(os.path.join(out, key, "classes", module + ".il")):
            if line.startswith("module "):
                inside = line.split()[1] == "\\" + module
            elif inside and ports.match(line):
                result.append(line)
        result.append("end\n")
with open(source, "w") as rtlil:
    rtlil.writelines(result)
PY
}

# timing model of a RAM wrapper: a register bank behind clk with 300 ps access and
# 50 ps setup and hold, a little slower than the platform's fakeram macros
ram_model() {
  local name=$1 verilog=$2 lib=$3
  {
    echo "library ($name) {"
    echo "  delay_model : table_lookup;"
    echo "  time_unit : \"1ps\";"
    echo "  capacitive_load_unit (1, ff);"
    echo "  voltage_unit : \"1V\";"
    echo "  current_unit : \"1mA\";"
    echo "  pulling_resistance_unit : \"1kohm\";"
    echo "  nom_voltage : 0.63;"
    echo "  nom_temperature : 100;"
    echo "  nom_process : 1;"
    awk '/^ *(input|output)/ {
        width = 1
        if (match($0, /\[[0-9]+:0\]/)) {
          width = substr($0, RSTART + 1, RLENGTH - 4) + 1
          if (!(width in seen)) {
            seen[width] = 1
            printf "  type (bus%d) {\n    base_type : array;\n    data_type : bit;\n    bit_width : %d;\n    bit_from : %d;\n    bit_to : 0;\n  }\n", width, width, width - 1
          }
        }
      }' "$verilog"
    echo "  cell ($name) {"
    awk '/^ *(input|output)/ {
        dir = $1
        gsub(/;/, "")
        port = $NF
        width = 1
        if (match($0, /\[[0-9]+:0\]/)) {
          width = substr($0, RSTART + 1, RLENGTH - 4) + 1
        }
        if (width > 1) {
          printf "    bus (%s) {\n      bus_type : bus%d;\n", port, width
        } else {
          printf "    pin (%s) {\n", port
        }
        printf "      direction : %s;\n", dir
        if (port == "clk") {
          printf "      clock : true;\n      capacitance : 1.0;\n"
        } else if (dir == "input") {
          printf "      capacitance : 1.0;\n"
          printf "      timing () {\n        related_pin : \"clk\";\n        timing_type : setup_rising;\n"
          printf "        rise_constraint (scalar) { values (\"50\"); }\n        fall_constraint (scalar) { values (\"50\"); }\n      }\n"
          printf "      timing () {\n        related_pin : \"clk\";\n        timing_type : hold_rising;\n"
          printf "        rise_constraint (scalar) { values (\"50\"); }\n        fall_constraint (scalar) { values (\"50\"); }\n      }\n"
        } else {
          printf "      timing () {\n        related_pin : \"clk\";\n        timing_type : rising_edge;\n"
          printf "        cell_rise (scalar) { values (\"300\"); }\n        cell_fall (scalar) { values (\"300\"); }\n"
          printf "        rise_transition (scalar) { values (\"20\"); }\n        fall_transition (scalar) { values (\"20\"); }\n      }\n"
        }
        printf "    }\n"
      }' "$verilog"
    echo "  }"
    echo "}"
  } >"$lib"
}

run_unit() {
  local build=$1 unit=$2
  local flist=rtl/sbr_$build.f
  local p variant ntaps key work top=${SBR_TOP:-sbr_$unit}
  p=$(sed -n 's/^-GP=//p' "$flist")
  variant=$(sed -n 's/^-GVARIANT=//p' "$flist")
  ntaps=$([ "$variant" = 1 ] && echo 31 || echo 15)

  # a unit without NTAPS or VARIANT is the same in both variants and runs once
  key=${top#sbr_}_p$p
  grep -q 'parameter NTAPS' "rtl/$unit/$top.v" && key=${key}_n$ntaps
  grep -q 'parameter VARIANT' "rtl/$unit/$top.v" && key=${key}_v$variant
  local name overrides="" blackboxes=""
  for name in ${SBR_PARAMS:-}; do
    overrides="$overrides -G $name"
    key=${key}_$(echo "${name%%=*}${name#*=}" | tr 'A-Z' 'a-z')
  done
  for name in ${SBR_MODELS:-}; do
    blackboxes="$blackboxes --blackboxed-module $name"
  done
  [ -n "${SBR_MODELS:-}" ] && key=${key}_models
  work=$out/$key
  if [ -f "$work/done" ]; then
    summarize
    return 0
  fi
  local start=$SECONDS
  if [ ! -f "$work/netlist.done" ]; then
    case " $steps " in
      *" synth "* | *" elab "*) ;;
      *)
        # time the classes written so far, level by level up to the first gap
        if [ ! -f "$work/classes.done" ]; then
          echo "$key: no netlist to time (run SBR_STEPS=synth first)"
          return 1
        fi
        time_unit
        echo "$key: some classes have no netlist yet (run SBR_STEPS=synth)"
        return 1
        ;;
    esac
    if [ ! -f "$work/classes.done" ]; then
      rm -rf "$work"
      mkdir -p "$work"
      elab_unit || return 1
      echo "$key: $(wc -l <"$work/classes.txt") classes written in $((SECONDS - start)) s"
    fi
    case " $steps " in
      *" synth "*) ;;
      *) return 0 ;;
    esac
    synth_unit || return 1
    echo "$key: netlists written in $((SECONDS - start)) s"
  fi
  case " $steps " in
    *" time "*) ;;
    *) return 0 ;;
  esac
  time_unit || return 1
  summarize
  echo "$key: done in $((SECONDS - start)) s"
  touch "$work/done"
}

# run a function on every word of standard input, at most $jobs at once; a failed call
# leaves its message in $work/failed
pool() {
  local function=$1 item
  rm -f "$work/failed"
  while read -r item; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    "$function" "$item" &
  done
  wait
  if [ -s "$work/failed" ]; then
    cat "$work/failed"
    return 1
  fi
}

# the file list of the build with each module of $SBR_MODELS cut down to its header and ports,
# because read_slang elaborates the body of a black box all the same
model_list() {
  python3 - "$flist" "$1" "$SBR_MODELS" <<'PY'
import os
import sys

source, target, names = sys.argv[1:4]
models = names.split()
folder = os.path.dirname(target)
lines = []


def read(path):
    for line in open(path):
        line = line.strip()
        if line.startswith("-f "):
            read(line[3:].strip())
        elif line:
            lines.append(line)


read(source)
with open(target, "w") as listing:
    for line in lines:
        name = os.path.basename(line)[: -len(".v")]
        if line.endswith(".v") and name in models:
            text = open(line).read()
            start = text.index("module " + name)
            end = text.index("\n);", start) + len("\n);")
            line = os.path.join(folder, name + ".v")
            open(line, "w").write(text[:end] + "\nendmodule\n")
        listing.write(line + "\n")
PY
}

elab_unit() {
  local list=$flist
  if [ -n "${SBR_MODELS:-}" ]; then
    mkdir -p "$work/stubs"
    list=$work/stubs/build.f
    model_list "$list" || return 1
  fi

  # elaborate with the instance parameters kept on every level
  if ! yosys -q -l "$work/elab.log" -p "
    read_slang -f $list -y rtl/$unit --top $top -G NTAPS=$ntaps$overrides --keep-hierarchy$blackboxes
    hierarchy -top $top
    write_rtlil $work/elab.il
  " >/dev/null 2>&1; then
    echo "$key: elaboration FAILED (see $work/elab.log)"
    return 1
  fi
  touch "$work/models.txt"
  if [ -n "${SBR_MODELS:-}" ] && ! attach_models "$work/elab.il" "$work/models.txt"; then
    echo "$key: a model is missing"
    return 1
  fi
  dedup "$work/elab.il" "$work/classes.il" "$work/classes.txt" "$work/classes" || return 1
  rm -f "$work/elab.il"
  touch "$work/classes.done"
}

synth_unit() {
  # each class on its own, its children as black boxes
  local class
  for class in $(cut -d' ' -f1 "$work/classes.txt"); do
    case " ${SBR_CLASSES:-$class} " in
      *" $class "*) echo "$class" ;;
    esac
  done | pool synth_class || return 1
  for class in $(cut -d' ' -f1 "$work/classes.txt"); do
    if [ ! -f "$work/$class.synth.done" ]; then
      echo "$key: $class not synthesized yet"
      return 1
    fi
  done
  touch "$work/netlist.done"
}

synth_class() {
  local class=$1
  # a class written by an earlier, interrupted run is kept
  if [ -f "$work/$class.synth.done" ]; then
    return 0
  fi
  if grep -q "^$class " "$work/models.txt"; then
    touch "$work/$class.synth.done"
    return 0
  fi
  case $class in
    sbr_ram_*)
      if ! yosys -q -l "$work/$class.synth.log" -p "
        read_rtlil $work/classes/$class.il
        blackbox $class
        write_verilog -noattr -blackboxes $work/$class.v
      " >/dev/null 2>&1; then
        echo "$key: black box of $class FAILED (see $work/$class.synth.log)" >>"$work/failed"
        return 0
      fi
      touch "$work/$class.synth.done"
      return 0
      ;;
  esac
  if ! yosys -q -l "$work/$class.synth.log" -p "
    read_rtlil $work/classes/$class.il
    hierarchy -top $class
    synth -top $class -booth -noabc
    rename -wire -suffix _reg t:\$_*DFF*
    dfflibmap -liberty $seq_lib $dont_use
    abc -D $period -constr $out/lib/abc.constr $abc_libs $dont_use
    opt_clean -purge
    setundef -zero
    hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
    insbuf -buf BUFx2_ASAP7_75t_R A Y
    opt_clean -purge
    tee -q -o $work/$class.stat stat $abc_libs
    write_verilog -noattr -noexpr -nohex -nodec $work/$class.v
  " >/dev/null 2>&1; then
    echo "$key: synthesis of $class FAILED (see $work/$class.synth.log)" >>"$work/failed"
    return 0
  fi
  touch "$work/$class.synth.done"
}

time_unit() {
  # time bottom-up, each class against the models of its children, one level of the
  # hierarchy after the other
  local level depth
  depth=$(awk '
    {
      level[$1] = 0
      for (i = 3; i <= NF; i++) {
        split($i, child, ":")
        if (level[child[1]] + 1 > level[$1]) {
          level[$1] = level[child[1]] + 1
        }
      }
      print level[$1], $1 > (work "/levels.txt")
      if (level[$1] > depth) {
        depth = level[$1]
      }
    }
    END {
      print depth + 0
    }' work="$work" "$work/classes.txt")
  for ((level = 0; level <= depth; level++)); do
    awk -v level="$level" '$1 == level {print $2}' "$work/levels.txt" | pool time_class || return 1
  done
}

time_class() {
  local class=$1 child children=""
  # a class timed by an earlier, interrupted run is kept
  if [ -f "$work/$class.result" ]; then
    return 0
  fi
  for child in $(awk -v class="$class" '$1 == class {for (i = 3; i <= NF; i++) print $i}' "$work/classes.txt"); do
    children="$children ${child%%:*}"
  done
  if [ ! -f "$work/netlist.done" ] && [ ! -f "$work/$class.synth.done" ]; then
    echo "$key: $class has no netlist" >>"$work/failed"
    return 0
  fi
  local run module
  read -r run module < <(awk -v class="$class" '$1 == class {print $2, $3}' "$work/models.txt")
  if [ -n "$run" ]; then
    # cells and flip-flops of the whole run, the slack of its top with its port budgets, and
    # the lowest hold and register-to-register slack of its classes
    sed "s/^library ($module)/library ($class)/; s/^  cell (\"$module\")/  cell (\"$class\")/" \
      "$out/$run/$module.lib" >"$work/$class.lib"
    awk -v class="$class" '
      BEGIN {
        hold = 1e9
        internal = 1e9
      }
      $9 != "-" && $9 + 0 < hold {
        hold = $9 + 0
      }
      $8 != "-" && $8 + 0 < internal {
        internal = $8 + 0
      }
      {
        cells = $6
        setup = $7
        flops = $10
      }
      END {
        printf "%s %d 0 %s %s %s\n", class, cells, setup, hold == 1e9 ? "-" : sprintf("%.1f", hold),
          internal == 1e9 ? "-" : sprintf("%.1f", internal)
        print flops > (work "/" class ".flops")
      }' work="$work" "$out/$run/summary.txt" >"$work/$class.result"
    return 0
  fi
  case $class in
    sbr_ram_*)
      ram_model "$class" "$work/$class.v" "$work/$class.lib"
      echo "$class 0 0 - - -" >"$work/$class.result"
      return 0
      ;;
  esac
  if ! SBR_MODULE=$class SBR_WORK=$work SBR_LIBDIR=$out/lib SBR_CHILDREN="$children" SBR_SDC=syn/sbr.sdc \
    sta -no_init -no_splash -exit syn/sbr_sta.tcl >"$work/$class.sta.log" 2>&1 ||
    [ ! -f "$work/$class.result" ]; then
    echo "$key: timing of $class FAILED (see $work/$class.sta.log)" >>"$work/failed"
  fi
}

summarize() {
  # cells and flip-flops per class including its children, then one line per class
  awk -v work="$work" -v unit="$unit" -v p="$p" '
    {
      class = $1
      count[class] = $2
      getline result < (work "/" class ".result")
      split(result, field, " ")
      flops[class] = 0
      netlist = work "/" class ".v"
      while ((getline line < netlist) > 0) {
        if (line ~ /^ +[A-Za-z0-9_]*DFF[A-Za-z0-9_]* /) {
          flops[class]++
        }
      }
      close(netlist)
      if ((getline line < (work "/" class ".flops")) > 0) {
        flops[class] = line + 0
      }
      total[class] = field[2]
      for (i = 3; i <= NF; i++) {
        split($i, child, ":")
        total[class] += child[2] * total[child[1]]
        flops[class] += child[2] * flops[child[1]]
      }
      printf "%-8s %3d %-24s %6d %8d %9d %8s %8s %8s %8d\n", unit, p, class, count[class], field[2], total[class],
        field[4], field[6], field[5], flops[class]
    }' "$work/classes.txt" >"$work/summary.txt"
}

status=0
for build in "$@"; do
  case $build in
    metro_*) units=$units_metro ;;
    campus_*) units=$units_campus ;;
    *) echo "unknown build $build"; exit 2 ;;
  esac
  for unit in ${SBR_UNITS:-$units}; do
    case " $units " in
      *" $unit "*) run_unit "$build" "$unit" || status=1 ;;
    esac
  done
done

# one line per class, then one line per unit: its worst setup slack is the lower of
# the top's (port budgets included) and every class's register-to-register slack
{
  printf "%-8s %3s %-24s %6s %8s %9s %8s %8s %8s %8s\n" unit P module copies cells total setup internal hold flops
  cat "$out"/*/summary.txt 2>/dev/null
} >"$out/timing.txt"
for work in "$out"/*/; do
  [ -f "$work/done" ] || continue
  awk -v key="$(basename "$work")" '
    BEGIN {
      setup = 1e9
      hold = 1e9
    }
    $8 != "-" && $8 + 0 < setup {
      setup = $8 + 0
    }
    $9 != "-" && $9 + 0 < hold {
      hold = $9 + 0
    }
    {
      top_setup = $7 + 0
      cells = $6
      flops = $10
    }
    END {
      if (top_setup < setup) {
        setup = top_setup
      }
      printf "%-16s %9d %8d %8.1f %8.1f\n", key, cells, flops, setup, hold
    }' "$work/summary.txt"
done >"$out/units.txt"
cat "$out/timing.txt"
echo
printf "%-16s %9s %8s %8s %8s\n" unit cells flops setup hold
cat "$out/units.txt"
awk '$4 < 0 || $5 < 0 {bad = 1} END {exit bad}' "$out/units.txt" || status=1
exit $status
