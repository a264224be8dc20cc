#!/usr/bin/env python3
"""Reset wrapper of a gatesyn netlist as a black box"""

import argparse
import re
import sys

# Name the wrapper, its register and the register's pins
# DFFASRHQNx1 holds the complement of D and drives it on QN, so the box's
# output reaches the old QN net through an inverter.
WRAPPER = "apl_rst_release"
INSTANCE = "u_rst_release"
REGISTER_CELL = "DFFASRHQNx1_ASAP7_75t_R"
TIE_HIGH_CELL = "TIEHIx1_ASAP7_75t_R"
INVERTER_CELL = "INVx1_ASAP7_75t_R"
BOX_INPUTS = (("clk", "CLK"), ("rst_n_i", "RESETN"), ("rst_meta_n_i", "D"))
BOX_OUTPUT = "rst_n_o"
BOX_NET = "box_rst_n"

STATEMENT = re.compile(r"^  (\S+) (\\\S+ |\S+) \(\n(.*?)\n  \);\n", re.M | re.S)
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def fail(message):
    print(f"box: {message}", file=sys.stderr)
    sys.exit(1)


def pins_of(body):
    pins = {}
    for line in body.split("\n"):
        found = PIN.match(line)
        if not found:
            fail(f"pin line not understood: {line.strip()}")
        pins[found.group(1)] = found.group(2).strip()
    return pins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()
    with open(args.netlist) as source:
        text = source.read()
    if text.count("\nmodule ") + text.startswith("module ") != 1:
        fail(f"{args.netlist} is not one flat module")
    if re.search(rf"\b{BOX_NET}\b", text):
        fail(f"{args.netlist} already has a net {BOX_NET}")

    # Find the wrapper's cells and the tie cells
    inside = []
    tied_high = set()
    for statement in STATEMENT.finditer(text):
        cell, name = statement.group(1), statement.group(2).strip()
        if name.lstrip("\\").startswith(INSTANCE + "."):
            inside.append(statement)
        if cell == TIE_HIGH_CELL:
            tied_high.update(pins_of(statement.group(3)).values())
    if len(inside) != 1:
        fail(f"{INSTANCE} holds {len(inside)} cells, not one register")

    # Check that the cell is the wrapper's register alone
    register = inside[0]
    name = register.group(2).strip()
    if register.group(1) != REGISTER_CELL:
        fail(f"{name} is a {register.group(1)}, not a {REGISTER_CELL}")
    pins = pins_of(register.group(3))
    if set(pins) != {"QN", "CLK", "D", "RESETN", "SETN"}:
        fail(f"{name} has the pins {sorted(pins)}")
    if pins["SETN"] not in tied_high:
        fail(f"the set pin of {name} is not tied high")

    # Put the box and its inverter in the register's place
    connections = ",\n".join(f"    .{box_pin}({pins[cell_pin]})" for box_pin, cell_pin in BOX_INPUTS)
    replacement = (
        f"  {WRAPPER} {INSTANCE} (\n{connections},\n    .{BOX_OUTPUT}({BOX_NET})\n  );\n"
        f"  {INVERTER_CELL} {BOX_NET}_inv (\n    .A({BOX_NET}),\n    .Y({pins['QN']})\n  );\n"
    )
    text = text[: register.start()] + replacement + text[register.end() :]
    first_wire = text.index("\n  wire ")
    text = text[:first_wire] + f"\n  wire {BOX_NET};" + text[first_wire:]
    with open(args.output, "w") as out:
        out.write(text)
    inputs = ", ".join(f"{box_pin} from {pins[cell_pin]}" for box_pin, cell_pin in BOX_INPUTS)
    print(f"box: {name} replaced by {WRAPPER} {INSTANCE} ({inputs})")


if __name__ == "__main__":
    main()
