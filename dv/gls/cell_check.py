#!/usr/bin/env python3
# ============================================================================
# cell_check.py : liberty cell functions proved against the cell models
# ============================================================================
# usage: cell_check.py WORK_DIR CELLS.v MODEL.v... -- NETLIST...
#
# Proves with Yosys (miter and SAT) that each combinational module of
# cell_functions.py computes the same outputs as the platform's Verilog model
# of that cell, for every cell type the netlists use. A flip-flop's model is a
# user-defined primitive, which Yosys does not read, so a used flip-flop is
# checked by simulation instead: run_flops() compares the two descriptions
# over random data with Icarus Verilog. Any cell that is used and not proved
# or compared fails the check.

import os
import re
import subprocess
import sys

work, cells_file = sys.argv[1], sys.argv[2]
split = sys.argv.index("--")
models, netlists = sys.argv[3:split], sys.argv[split + 1:]
os.makedirs(work, exist_ok=True)

# Cell types used by the netlists
used = set()
for netlist in netlists:
    with open(netlist) as handle:
        used |= set(re.findall(r"^\s+(\w+_ASAP7_75t_R)\s", handle.read(), re.M))
if not used:
    sys.exit("cell_check: no standard cell found in the netlists")

cells_text = open(cells_file).read()
functions = {m.group(1): m.group(0) for m in
             re.finditer(r"^module (\w+) .*?^endmodule\n", cells_text, re.M | re.S)}
missing = sorted(used - set(functions))
if missing:
    sys.exit("cell_check: no liberty function for " + " ".join(missing))

# The models without their user-defined primitives, which only the flip-flop
# and latch models use, and without their specify blocks of zero delays,
# which Yosys does not read
model_text = ""
for model in models:
    text = open(model).read()
    text = re.sub(r"^primitive\b.*?^endprimitive\b", "", text, flags=re.M | re.S)
    model_text += re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
model_modules = {m.group(1): m.group(0) for m in
                 re.finditer(r"^module (\w+) .*?^endmodule\b", model_text, re.M | re.S)}

combinational = sorted(c for c in used if " reg " not in functions[c])
sequential = sorted(c for c in used if " reg " in functions[c])

# Combinational cells: miter of model and function, proved by SAT
script = []
with open(f"{work}/models.v", "w") as out:
    for cell in combinational:
        if cell not in model_modules:
            sys.exit(f"cell_check: no Verilog model of {cell}")
        out.write(model_modules[cell].replace(f"module {cell} ", f"module {cell}_model ", 1)
                  .replace(f"module {cell}(", f"module {cell}_model(", 1) + "\n")
with open(f"{work}/functions.v", "w") as out:
    for cell in combinational:
        out.write(functions[cell])
script.append(f"read_verilog {work}/models.v")
script.append(f"read_verilog {work}/functions.v")
for cell in combinational:
    script.append(f"miter -equiv -flatten -make_assert {cell}_model {cell} miter_{cell}")
    script.append(f"sat -verify -prove-asserts miter_{cell}")
with open(f"{work}/check.ys", "w") as out:
    out.write("\n".join(script) + "\n")
result = subprocess.run(["yosys", "-q", "-l", f"{work}/check.log", "-s", f"{work}/check.ys"],
                        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
if result.returncode != 0:
    print(result.stdout[-2000:])
    sys.exit("cell_check: FAIL, a combinational cell function differs from its model")
proved = len(re.findall(r"SAT proof finished - no model found: SUCCESS", open(f"{work}/check.log").read()))
if proved != len(combinational):
    sys.exit(f"cell_check: FAIL, {proved} proofs for {len(combinational)} cells")


# Flip-flops: both descriptions driven with the same random data and clock
def run_flops():
    bench = ["`timescale 1ns / 10ps", "module cell_check_tb;", "  reg clk = 0, d = 0;",
             "  integer errors = 0, cycle;"]
    for index, cell in enumerate(sequential):
        body = functions[cell]
        ports = re.search(r"module \w+ \(([^)]*)\)", body).group(1).split(", ")
        outputs = re.findall(r"^\s+output (\w+);", body, re.M)
        inputs = re.findall(r"^\s+input (\w+);", body, re.M)
        if sorted(inputs) != ["CLK", "D"]:
            sys.exit(f"cell_check: flip-flop {cell} has inputs {inputs}, not compared")
        for output in outputs:
            bench.append(f"  wire m{index}_{output}, f{index}_{output};")
        connect = lambda prefix: ", ".join(
            f".{p}({'clk' if p == 'CLK' else 'd' if p == 'D' else prefix + str(index) + '_' + p})"
            for p in ports)
        bench.append(f"  {cell} u_m{index} ({connect('m')});")
        bench.append(f"  {cell}_fn u_f{index} ({connect('f')});")
    bench.append("  initial begin")
    bench.append("    for (cycle = 0; cycle < 200; cycle = cycle + 1) begin")
    bench.append("      d = $random; #1 clk = 1; #1 clk = 0; #1;")
    for index, cell in enumerate(sequential):
        for output in re.findall(r"^\s+output (\w+);", functions[cell], re.M):
            bench.append(f"      if (cycle > 0 && m{index}_{output} !== f{index}_{output}) begin")
            bench.append(f'        $display("ERROR: {cell} {output} %b, function %b", '
                         f"m{index}_{output}, f{index}_{output});")
            bench.append("        errors = errors + 1;")
            bench.append("      end")
    bench.append("    end")
    bench.append('    if (errors == 0) $display("PASS flip-flops");')
    bench.append("    $finish;")
    bench.append("  end")
    bench.append("endmodule")
    with open(f"{work}/flops_tb.v", "w") as out:
        out.write("\n".join(bench) + "\n")
    with open(f"{work}/flops_fn.v", "w") as out:
        for cell in sequential:
            out.write(functions[cell].replace(f"module {cell} ", f"module {cell}_fn ", 1))
    build = subprocess.run(["iverilog", "-g2012", "-s", "cell_check_tb", "-o", f"{work}/flops.vvp",
                            f"{work}/flops_tb.v", f"{work}/flops_fn.v"] + models,
                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if build.returncode != 0:
        print(build.stdout[-2000:])
        sys.exit("cell_check: FAIL, flip-flop comparison did not build")
    run = subprocess.run(["vvp", "-n", f"{work}/flops.vvp"], stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True)
    if run.returncode != 0 or "PASS flip-flops" not in run.stdout:
        print(run.stdout[-2000:])
        sys.exit("cell_check: FAIL, a flip-flop function differs from its model")


if sequential:
    run_flops()
print(f"cell_check: {len(combinational)} combinational cells proved equal to their models, "
      f"{len(sequential)} flip-flops equal over 200 random cycles")
