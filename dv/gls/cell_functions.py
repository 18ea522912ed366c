#!/usr/bin/env python3
# ============================================================================
# cell_functions.py : standard cell modules from their liberty functions
# ============================================================================
# usage: cell_functions.py OUT.v LIBERTY...
#
# Writes one Verilog module per standard cell of the liberty files, with the
# cell's pins and the function the liberty file gives each output: one
# continuous assignment per output, and one register per flip-flop, clocked on
# its clocked_on edge and loaded with its next_state. These are the
# descriptions synthesis mapped to. A cell whose output has no function, or
# whose state group is one this script does not model (latches, state
# tables, asynchronous clear or preset), gets no module, so a netlist that
# holds it fails to elaborate instead of simulating a guess.

import gzip
import re
import sys

TOKEN = re.compile(
    r'(?P<open>(?P<group>\w+)\s*\((?P<args>[^()]*)\)\s*\{)'
    r'|(?P<close>\})'
    r'|(?P<attr>(?P<name>\w+)\s*:\s*(?P<value>"[^"]*"|[^;\n]*)\s*;)'
    r'|(?P<comment>/\*.*?\*/)',
    re.S,
)

SUPPORTED_FF = {"clocked_on", "next_state", "power_down_function"}


def read(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def cells_of(text):
    """Yields (name, pins, states): pins maps a pin to its attributes, states
    lists (kind, names, attributes) of the cell's ff, latch and statetable
    groups."""
    stack = []
    cell = None
    for match in TOKEN.finditer(text):
        if match.group("open"):
            group = match.group("group")
            args = match.group("args").replace('"', "").strip()
            entry = {"group": group, "args": args, "attrs": {}}
            stack.append(entry)
            if group == "cell" and len(stack) == 2:
                cell = {"name": args, "pins": {}, "states": []}
        elif match.group("close"):
            if not stack:
                sys.exit("cell_functions: unbalanced braces")
            entry = stack.pop()
            if cell is None:
                continue
            if entry["group"] == "pin" and len(stack) == 2:
                cell["pins"][entry["args"]] = entry["attrs"]
            elif entry["group"] in ("ff", "latch", "statetable", "ff_bank", "latch_bank") \
                    and len(stack) == 2:
                cell["states"].append((entry["group"], entry["args"], entry["attrs"]))
            elif entry["group"] == "cell" and len(stack) == 1:
                yield cell["name"], cell["pins"], cell["states"]
                cell = None
        elif match.group("attr") and stack:
            stack[-1]["attrs"][match.group("name")] = match.group("value").strip().strip('"')


FUNC_TOKEN = re.compile(r"\s*(?:(?P<id>[A-Za-z_][A-Za-z0-9_]*)|(?P<const>[01])|(?P<op>[!'*&+|^()]))")


def expression(function, names):
    """Liberty function to a Verilog expression. Operators: ! and ' (not),
    * & and a space (and), + | (or), ^ (xor), parentheses, 0 and 1."""
    tokens = []
    position = 0
    function = function.strip()
    while position < len(function):
        match = FUNC_TOKEN.match(function, position)
        if not match or match.end() == position:
            raise ValueError(f"unparsed function '{function}'")
        position = match.end()
        if match.group("id"):
            if match.group("id") not in names:
                raise ValueError(f"unknown name {match.group('id')} in '{function}'")
            tokens.append(("id", match.group("id")))
        elif match.group("const"):
            tokens.append(("id", "1'b" + match.group("const")))
        else:
            tokens.append(("op", match.group("op")))

    # Recursive descent: or > xor > and > unary, with implicit and by
    # juxtaposition.
    index = 0

    def peek():
        return tokens[index] if index < len(tokens) else (None, None)

    def primary():
        nonlocal index
        kind, value = peek()
        if kind == "op" and value == "!":
            index += 1
            result = f"~{primary()}"
        elif kind == "op" and value == "(":
            index += 1
            inner = or_expr()
            if peek() != ("op", ")"):
                raise ValueError(f"missing ) in '{function}'")
            index += 1
            result = f"({inner})"
        elif kind == "id":
            index += 1
            result = value
        else:
            raise ValueError(f"unexpected {value} in '{function}'")
        while peek() == ("op", "'"):
            index += 1
            result = f"~{result}"
        return result

    def and_expr():
        nonlocal index
        terms = [primary()]
        while True:
            kind, value = peek()
            if kind == "op" and value in ("*", "&"):
                index += 1
                terms.append(primary())
            elif kind == "id" or (kind == "op" and value in ("!", "(")):
                terms.append(primary())
            else:
                break
        return " & ".join(terms) if len(terms) == 1 else "(" + " & ".join(terms) + ")"

    def xor_expr():
        nonlocal index
        terms = [and_expr()]
        while peek() == ("op", "^"):
            index += 1
            terms.append(and_expr())
        return terms[0] if len(terms) == 1 else "(" + " ^ ".join(terms) + ")"

    def or_expr():
        nonlocal index
        terms = [xor_expr()]
        while peek()[1] in ("+", "|") and peek()[0] == "op":
            index += 1
            terms.append(xor_expr())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    result = or_expr()
    if index != len(tokens):
        raise ValueError(f"trailing text in '{function}'")
    return result


def module(name, pins, states):
    """Verilog of one cell, or None with the reason."""
    inputs = sorted(p for p, a in pins.items() if a.get("direction") == "input")
    outputs = sorted(p for p, a in pins.items() if a.get("direction") == "output")
    if not outputs or any(a.get("direction") not in ("input", "output") for a in pins.values()):
        return None, "pins other than inputs and outputs, or no output"
    lines = []
    names = set(inputs)
    for kind, args, attrs in states:
        if kind != "ff" or set(attrs) - SUPPORTED_FF:
            return None, f"state group {kind} ({', '.join(sorted(attrs))})"
        state, state_n = (a.strip() for a in args.split(","))
        clock = attrs["clocked_on"].strip()
        edge = "negedge" if clock.startswith("!") else "posedge"
        clock = clock.lstrip("!").strip()
        if clock not in inputs:
            return None, f"clock {attrs['clocked_on']}"
        names |= {state, state_n}
        lines.append(f"  reg {state};")
        lines.append(f"  wire {state_n} = ~{state};")
        lines.append(f"  always @({edge} {clock}) {state} <= {expression(attrs['next_state'], set(inputs))};")
    for output in outputs:
        function = pins[output].get("function")
        if function is None:
            return None, f"output {output} without function"
        lines.append(f"  assign {output} = {expression(function, names)};")
    ports = ", ".join(outputs + inputs)
    header = [f"module {name} ({ports});"]
    header += [f"  output {o};" for o in outputs]
    header += [f"  input {i};" for i in inputs]
    return "\n".join(header + lines + ["endmodule", ""]), None


def main():
    out_path, libraries = sys.argv[1], sys.argv[2:]
    written, skipped = [], []
    body = []
    for library in libraries:
        for name, pins, states in cells_of(read(library)):
            try:
                text, reason = module(name, pins, states)
            except ValueError as error:
                text, reason = None, str(error)
            if text is None:
                skipped.append(f"{name}: {reason}")
            else:
                written.append(name)
                body.append(text)
    if not written:
        sys.exit("cell_functions: no cell read")
    with open(out_path, "w") as out:
        out.write("// Generated by dv/gls/cell_functions.py from the liberty files below.\n")
        out.write("// Do not edit.\n")
        for library in libraries:
            out.write(f"//   {library}\n")
        out.write("// Cells left out:\n")
        for line in skipped:
            out.write(f"//   {line}\n")
        out.write("\n`timescale 1ns / 10ps\n\n")
        out.write("\n".join(body))
    print(f"cell_functions: {len(written)} cells written, {len(skipped)} left out")


if __name__ == "__main__":
    main()
