#!/usr/bin/env python3
# ============================================================================
# plain_ports.py : unit netlist ports renamed to plain identifiers
# ============================================================================
# usage: plain_ports.py OUT_DIR TOP_NETLIST UNIT_NETLIST...
#
# The unit netlists name their ports after the interface members they came
# from, as escaped identifiers (\pic.start ). Verilator's hierarchical build
# writes a wrapper for each block that does not escape such names, so each
# escaped port of a unit is renamed to a plain identifier (pic__start) in the
# unit netlist and in the pin connections of the top-level netlist. Nothing
# else changes. Writes the renamed netlists to OUT_DIR as <unit>.v and the
# top level under its own file name, and for each unit a module of its ports
# alone (<unit>_ports.v). OUT_DIR/netlists.f lists the top level and the port
# modules: Verilator plans the hierarchical build from them, and each unit's
# own run is then given its netlist, so that no run reads every netlist.
# OUT_DIR/hier.vlt makes each unit with flip-flops a hierarchical block, and
# OUT_DIR/blocks.txt lists them. A unit without flip-flops, all of whose
# outputs follow its inputs in the same cycle, is verilated with the top level
# instead, from its netlist.

import os
import re
import sys

out_dir, top_file, unit_files = sys.argv[1], sys.argv[2], sys.argv[3:]
os.makedirs(out_dir, exist_ok=True)

ESCAPED = re.compile(r"\\(\S+) ")
renames = {}
units = []
written = []
inline = []

for path in unit_files:
    text = open(path).read()
    header = re.search(r"^module (\w+)\((.*?)\);", text, re.M | re.S)
    if header is None:
        sys.exit(f"plain_ports: no module header in {path}")
    module = header.group(1)
    plain_names = set(re.findall(r"\b[A-Za-z_]\w*\b", text))
    mapping = {}
    for port in (p.strip() for p in header.group(2).split(",")):
        if not port.startswith("\\"):
            continue
        name = port[1:]
        plain = re.sub(r"\W", "_", name.replace(".", "__"))
        if plain in plain_names or plain in mapping.values():
            sys.exit(f"plain_ports: {module}: {plain} for \\{name} is taken")
        mapping[name] = plain
    text = ESCAPED.sub(lambda m: (mapping[m.group(1)] + " ") if m.group(1) in mapping
                       else m.group(0), text)
    renames[module] = mapping
    units.append(module)
    with open(os.path.join(out_dir, f"{module}.v"), "w") as handle:
        handle.write(text)
    header = re.search(r"^module (\w+)\((.*?)\);", text, re.M | re.S)
    ports = re.findall(r"^\s*(?:input|output)\b[^;]*;", text, re.M)
    if len(ports) != len(header.group(2).split(",")):
        sys.exit(f"plain_ports: {module}: {len(ports)} port declarations for "
                 f"{len(header.group(2).split(','))} ports")
    if not re.search(r"^\s*DFF\w*_ASAP7_75t_R\s", text, re.M):
        inline.append(module)
        written.append(os.path.join(out_dir, f"{module}.v"))
        continue
    out = os.path.join(out_dir, f"{module}_ports.v")
    with open(out, "w") as handle:
        handle.write(header.group(0) + "\n" + "\n".join(ports) + "\nendmodule\n")
    written.append(out)

# Pin connections of the top level: .\pic.start (net) on an instance of a unit
top = open(top_file).read()
count = 0


def rename_instance(match):
    global count
    module, body = match.group(1), match.group(0)
    mapping = renames.get(module)
    if not mapping:
        return body

    def pin(pin_match):
        global count
        name = pin_match.group(1)
        if name not in mapping:
            sys.exit(f"plain_ports: {module} has no port \\{name}")
        count += 1
        return "." + mapping[name] + " "

    return re.sub(r"\.\\(\S+) ", pin, body)


top = re.sub(r"^\s*(\w+)\s+\S+\s*\(.*?\);", rename_instance, top, flags=re.M | re.S)
expected = sum(len(m) for m in renames.values())
if count < expected:
    sys.exit(f"plain_ports: {count} pins renamed in {top_file}, {expected} expected")
out = os.path.join(out_dir, os.path.basename(top_file))
with open(out, "w") as handle:
    handle.write(top)
written.insert(0, out)

with open(os.path.join(out_dir, "netlists.f"), "w") as handle:
    handle.write("\n".join(os.path.abspath(p) for p in written) + "\n")
with open(os.path.join(out_dir, "hier.vlt"), "w") as handle:
    handle.write("`verilator_config\n")
    for module in units:
        if module not in inline:
            handle.write(f'hier_block -module "{module}"\n')
with open(os.path.join(out_dir, "blocks.txt"), "w") as handle:
    handle.write("".join(f"{m}\n" for m in units if m not in inline))
print(f"plain_ports: {expected} ports of {len(units)} units renamed, {count} pins, "
      f"verilated with the top level: {' '.join(inline) or 'none'}")
