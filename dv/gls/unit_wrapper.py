#!/usr/bin/env python3
# ============================================================================
# unit_wrapper.py : unit netlists wrapped into the RTL design
# ============================================================================
# usage: unit_wrapper.py OUT_DIR SYN_DIR UNIT...

import os
import re
import sys

out_dir, syn_dir, units = sys.argv[1], sys.argv[2], sys.argv[3:]


def expand(file_list):
    files = []
    for line in open(file_list):
        line = line.strip()
        if line.startswith("-f"):
            files += expand(line.split()[1])
        elif line:
            files.append(line)
    return files


rtl_files = expand("rtl/ids.f")
generated = []

for unit in units:
    name = f"ids_{unit}"
    rtl_file = next((f for f in rtl_files if os.path.basename(f) == f"{name}.sv"), None)
    if rtl_file is None:
        sys.exit(f"unit_wrapper: {name}.sv is not in rtl/ids.f")
    rtl_files.remove(rtl_file)
    header = re.search(rf"^module\s+{name}\b.*?\);", open(rtl_file).read(), re.S | re.M)

    netlist_file = f"{syn_dir}/{unit}/results/asap7/{name}/base/1_2_yosys.v"
    netlist = open(netlist_file).read()
    start = netlist.find(f"module {name}(")
    if header is None or start < 0:
        sys.exit(f"unit_wrapper: no module {name} in {rtl_file} or {netlist_file}")
    ports = netlist[start + len(f"module {name}(") : netlist.index(");", start)]

    # Escaped netlist names end in a space, interface members do not
    pins = []
    for port in (p.strip() for p in ports.split(",")):
        target = port[1:] if port.startswith("\\") else port
        pin = port + " " if port.startswith("\\") else port
        pins.append(f"      .{pin}({target})")

    with open(f"{out_dir}/{name}_wrap.sv", "w") as out:
        out.write(f"{header.group(0)}\n\n  {name}_gl u_netlist (\n")
        out.write(",\n".join(pins))
        out.write("\n  );\n\nendmodule\n")
    with open(f"{out_dir}/{name}_gl.v", "w") as out:
        out.write(netlist.replace(f"module {name}(", f"module {name}_gl(", 1))
    generated += [f"{out_dir}/{name}_wrap.sv", f"{out_dir}/{name}_gl.v"]

with open(f"{out_dir}/files.f", "w") as out:
    out.write("+define+IDS_ASAP7_MACROS\n")
    for path in rtl_files + ["syn/ids_ram_macros.v"]:
        out.write(path if path.startswith("+") else os.path.abspath(path))
        out.write("\n")
    out.write("\n".join(os.path.abspath(path) for path in generated) + "\n")
