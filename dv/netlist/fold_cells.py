#!/usr/bin/env python3
"""usage: fold_cells.py CELL_MODELS... --netlist IN OUT
       fold_cells.py CELL_MODELS... --library OUT
"""

import re
import sys

GATE_OPERATORS = {"and": " & ", "or": " | "}
MODULE_PATTERN = re.compile(r"^module\s+(\S+)\s*\(([^)]*)\);")
GATE_PATTERN = re.compile(r"^\s*(and|or|not|buf)\s*\(([^)]*)\);")
INSTANCE_PATTERN = re.compile(r"^\s*(\S+)\s+(\S+(?: )?)\s*\($")
PIN_PATTERN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
CONSTANTS = ("1'b0", "1'b1")

# Flops by name: asynchronous set and reset, clock edge, inverted output
FLOP_PATTERN = re.compile(r"^DFF(ASR)?([HL])Q(N?)x\w+_ASAP7_75t_R$")
FLOP_GROUP_WIDTH = 1024


def read_models(paths):
    """Cell name to (inputs, {output: expression over the input names})."""
    models = {}
    for path in paths:
        name = None
        for line in open(path):
            match = MODULE_PATTERN.match(line)
            if match:
                name = match.group(1)
                ports = [port.strip() for port in match.group(2).split(",")]
                inputs, outputs, gates = [], [], {}
                continue
            if name is None:
                continue
            words = line.split()
            if words and words[0] in ("input", "output"):
                names = [word.strip(",;") for word in words[1:]]
                (inputs if words[0] == "input" else outputs).extend(names)
                continue
            match = GATE_PATTERN.match(line)
            if match:
                pins = [pin.strip() for pin in match.group(2).split(",")]
                gates[pins[0]] = (match.group(1), pins[1:])
                continue
            if line.startswith("endmodule"):
                if gates and all(output in gates for output in outputs):
                    inputs.sort(key=ports.index)
                    models[name] = (inputs, {output: fold(output, gates, inputs)
                                             for output in outputs})
                name = None
    return models


def fold(net, gates, inputs):
    if net in inputs or net in CONSTANTS:
        return net
    kind, operands = gates[net]
    terms = [fold(operand, gates, inputs) for operand in operands]
    if kind == "not":
        return "~" + terms[0]
    if kind == "buf":
        return terms[0]
    return "(" + GATE_OPERATORS[kind].join(terms) + ")"


def substitute(expression, pins):
    # A net is a name, a bit of a vector or a constant, each bound tighter than any operator
    return re.sub(r"(?<!')\b[A-Za-z_]\w*\b", lambda match: pins[match.group(0)], expression)


def read_netlist(models, source):
    """Netlist lines, with each instance of a folded cell as (cell, name, pins)."""
    items = []
    lines = iter(open(source))
    for line in lines:
        if line.lstrip().startswith("(*"):
            continue
        match = INSTANCE_PATTERN.match(line)
        if not match or not (match.group(1) in models or FLOP_PATTERN.match(match.group(1))):
            items.append(line)
            continue
        pins = {}
        for pin_line in lines:
            if pin_line.strip() == ");":
                break
            pin = PIN_PATTERN.match(pin_line)
            if not pin:
                sys.exit(f"unparsed pin line of {match.group(2)}: {pin_line.strip()}")
            if pin.group(2).strip():
                pins[pin.group(1)] = pin.group(2)
        items.append((match.group(1), match.group(2), pins))
    return items


def tied_nets(models, items):
    """Nets driven by a tie cell, with their value."""
    tied = {}
    for item in items:
        if isinstance(item, tuple) and item[0] in models:
            cell, _, pins = item
            for output, expression in models[cell][1].items():
                if expression in CONSTANTS and output in pins:
                    tied[pins[output].strip()] = expression
    return tied


def flop_group(cell, pins, tied):
    """Clock edge, clock net and asynchronous control of a flop, or None to keep it."""
    match = FLOP_PATTERN.match(cell)
    edge = "posedge" if match.group(2) == "H" else "negedge"
    control = None
    if match.group(1):
        reset = pins.get("RESETN", "").strip()
        preset = pins.get("SETN", "").strip()
        reset_value = tied.get(reset, reset)
        preset_value = tied.get(preset, preset)
        # A flop with both pins live is kept, because the edge-triggered form below does not
        # follow the cell when one of them is released while the other is still low.
        if "1'b0" in (reset_value, preset_value):
            return None
        if reset_value != "1'b1" and preset_value != "1'b1":
            return None
        if reset_value != "1'b1":
            control = (reset, "1'b0")
        elif preset_value != "1'b1":
            control = (preset, "1'b1")
    return (edge, pins["CLK"].strip(), control)


def write_flops(groups, target, first_index):
    index = first_index
    for (edge, clock, control), flops in groups.items():
        for start in range(0, len(flops), FLOP_GROUP_WIDTH):
            chunk = flops[start:start + FLOP_GROUP_WIDTH]
            state = f"folded_flops_{index}"
            index += 1
            target.write(f"  reg [{len(chunk) - 1}:0] {state};\n")
            events = f"{edge} {clock} "
            if control:
                events += f"or negedge {control[0]} "
            target.write(f"  always @({events})\n")
            if control:
                target.write(f"    if (!{control[0]} ) {state} <= {{{len(chunk)}{{{control[1]}}}}};\n")
                target.write("    else ")
            else:
                target.write("    ")
            target.write(f"{state} <= {{\n")
            target.write(",\n".join(f"      {data}" for data, _, _ in reversed(chunk)))
            target.write("};\n")
            for bit, (_, output, inverted) in enumerate(chunk):
                target.write(f"  assign {output} = {'~' if inverted else ''}{state}[{bit}];\n")
    return index


def fold_netlist(models, source, target):
    items = read_netlist(models, source)
    tied = tied_nets(models, items)
    counts = {"cells": 0, "flops": 0, "kept": 0}
    groups = {}
    flop_index = 0
    for item in items:
        if isinstance(item, str):
            # Folded flops go at the end of their module, after every net they use
            if item.startswith("endmodule"):
                flop_index = write_flops(groups, target, flop_index)
                groups = {}
            target.write(item)
            continue
        cell, name, pins = item
        if cell in models:
            inputs, outputs = models[cell]
            missing = [port for port in inputs if port not in pins]
            if missing:
                sys.exit(f"{name} leaves input {missing[0]} unconnected")
            for output, expression in outputs.items():
                if output in pins:
                    target.write(f"  assign {pins[output]} = {substitute(expression, pins)};\n")
            counts["cells"] += 1
            continue
        key = flop_group(cell, pins, tied)
        output = "QN" if FLOP_PATTERN.match(cell).group(3) else "Q"
        if key is None:
            target.write(f"  {cell} {name} (\n")
            target.write(",\n".join(f"    .{pin}({net})" for pin, net in pins.items()))
            target.write("\n  );\n")
            counts["kept"] += 1
            continue
        if "D" not in pins:
            sys.exit(f"{name} leaves input D unconnected")
        if output in pins:
            groups.setdefault(key, []).append((pins["D"], pins[output], output == "QN"))
        counts["flops"] += 1
    print(f"folded {counts['cells']} combinational cells and {counts['flops']} flops"
          f" into {flop_index} flop vectors, kept {counts['kept']} flop instances")


def write_library(models, target):
    for name, (inputs, outputs) in sorted(models.items()):
        ports = ", ".join(list(outputs) + inputs)
        target.write(f"module {name} ({ports});\n")
        target.write("".join(f"  input {port};\n" for port in inputs))
        target.write("".join(f"  output {port};\n" for port in outputs))
        for output, expression in outputs.items():
            target.write(f"  assign {output} = {expression};\n")
        target.write("endmodule\n\n")


def main():
    arguments = sys.argv[1:]
    if "--netlist" in arguments:
        split = arguments.index("--netlist")
        source, destination = arguments[split + 1:split + 3]
    elif "--library" in arguments:
        split = arguments.index("--library")
        source, destination = None, arguments[split + 1]
    else:
        sys.exit(__doc__)
    models = read_models(arguments[:split])
    if not models:
        sys.exit("no combinational cell models found")
    with open(destination, "w") as target:
        if source:
            fold_netlist(models, source, target)
        else:
            write_library(models, target)


if __name__ == "__main__":
    main()
