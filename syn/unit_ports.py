#!/usr/bin/env python3
"""Unit outputs of nbk_chip not driven from a flop, the paths they start
between units, and a check of the logic_ports table of syn/constraint.sdc.

usage: unit_ports.py CHIP_JSON CONSTRAINT_SDC
"""

import collections
import json
import re
import sys

FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre", "$ff"}
MACRO_PREFIX = "RM_IHPSG13_"

# Chip pins keep the chip's own budget, so they are left out of the table
CHIP_PINS = {"clk", "rst_n", "disc", "adc_start", "adc_done", "adc_code", "link_rx", "link_tx",
             "fe_channel_enable", "fe_threshold_trim", "fe_test_pulse_level"}


def unit_name(module):
    return module.split("$")[0]


def output_drivers(module):
    drivers = {}
    for name, cell in module["cells"].items():
        for port, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"][port]:
                    drivers[bit] = (name, cell)
    return drivers


def is_register(cell):
    return cell["type"] in FLOPS or cell["type"].startswith(MACRO_PREFIX)


def unit_outputs(module):
    """Per output port: how it is driven and the inputs its logic reads."""
    drivers = output_drivers(module)
    input_bits = {}
    for port, info in module["ports"].items():
        if info["direction"] == "input":
            for bit in info["bits"]:
                input_bits[bit] = port

    def cone(bit):
        inputs = set()
        stack = [bit]
        seen = set()
        while stack:
            bit = stack.pop()
            if isinstance(bit, str) or bit in seen:
                continue
            seen.add(bit)
            if bit in input_bits:
                inputs.add(input_bits[bit])
            elif bit in drivers:
                _, cell = drivers[bit]
                if is_register(cell):
                    continue
                for port, direction in cell["port_directions"].items():
                    if direction == "input":
                        stack.extend(cell["connections"][port])
        return inputs

    result = {}
    for port, info in module["ports"].items():
        if info["direction"] != "output":
            continue
        kinds = set()
        inputs = set()
        for bit in info["bits"]:
            if isinstance(bit, str):
                kinds.add("constant")
            elif bit in input_bits:
                kinds.add("input")
                inputs.add(input_bits[bit])
            elif bit in drivers and is_register(drivers[bit][1]):
                kinds.add("flop")
            else:
                kinds.add("logic")
                inputs |= cone(bit)
        result[port] = (kinds, inputs)
    return result


def connections(top, modules):
    """Per unit input port: the unit output ports that reach it, each with
    1 if the path passes top-level glue and 0 if it is a plain wire."""
    drivers = output_drivers(top)
    feeds = collections.defaultdict(set)
    for cell in top["cells"].values():
        if cell["type"] not in modules:
            continue
        receiver = unit_name(cell["type"])
        for port, direction in cell["port_directions"].items():
            if direction != "input":
                continue
            stack = [(bit, 0) for bit in cell["connections"][port]]
            seen = set()
            while stack:
                bit, glue = stack.pop()
                if isinstance(bit, str) or (bit, glue) in seen or bit not in drivers:
                    continue
                seen.add((bit, glue))
                _, source = drivers[bit]
                if source["type"] in modules:
                    for source_port, bits in source["connections"].items():
                        if bit in bits and source["port_directions"][source_port] == "output":
                            feeds[(receiver, port)].add(
                                (unit_name(source["type"]), source_port, glue))
                else:
                    for source_port, direction in source["port_directions"].items():
                        if direction == "input":
                            stack.extend((next_bit, 1) for next_bit in source["connections"][source_port])
    return feeds


def sdc_table(path):
    """The logic_ports table as {(unit, direction, port): depth}."""
    text = open(path).read()
    match = re.search(r"^set logic_ports \{(.*?)^\}", text, re.S | re.M)
    if not match:
        sys.exit("FAILED: no logic_ports table in " + path)
    tokens = re.findall(r"[{}]|[^\s{}]+", match.group(1))
    table = {}
    position = 0

    def group():
        nonlocal position
        words = []
        assert tokens[position] == "{"
        position += 1
        while tokens[position] != "}":
            if tokens[position] == "{":
                words.append(group())
            else:
                words.append(tokens[position])
                position += 1
        position += 1
        return words

    while position < len(tokens):
        unit = tokens[position]
        position += 1
        entries = group()
        for index in range(0, len(entries), 3):
            direction, depth, ports = entries[index:index + 3]
            for port in ports:
                table[(unit, direction, port)] = int(depth)
    return table


def main():
    design = json.load(open(sys.argv[1]))["modules"]
    top = design["nbk_chip"]
    modules = {name for name in design if name != "nbk_chip" and not name.startswith(MACRO_PREFIX)}
    outputs = {}
    for name in sorted(modules):
        outputs.setdefault(unit_name(name), {})
        for port, (kinds, inputs) in unit_outputs(design[name]).items():
            known = outputs[unit_name(name)].get(port, (set(), set()))
            outputs[unit_name(name)][port] = (known[0] | kinds, known[1] | inputs)
    feeds = connections(top, modules)

    # Depth: units passed through logic since the last flop. A gate of
    # top-level glue belongs to no unit, so it counts as one more unit.
    depth = {}

    def output_depth(unit, port, path=()):
        if (unit, port) in path:
            sys.exit("FAILED: combinational loop through " + " ".join(f"{u}.{p}" for u, p in path))
        if (unit, port) not in depth:
            kinds, inputs = outputs[unit][port]
            if not kinds & {"logic", "input"}:
                depth[(unit, port)] = 0
            else:
                depth[(unit, port)] = 1 + max(
                    [input_depth(unit, name, path + ((unit, port),)) for name in inputs] or [0])
        return depth[(unit, port)]

    def input_depth(unit, port, path=()):
        return max([output_depth(u, p, path) + glue for u, p, glue in feeds.get((unit, port), ())]
                   or [0])

    found = {}
    print("Unit outputs not driven from a flop (depth, inputs read)")
    for unit in sorted(outputs):
        for port in sorted(outputs[unit]):
            level = output_depth(unit, port)
            if level and port not in CHIP_PINS:
                found[(unit, "output", port)] = level
                inputs = sorted(outputs[unit][port][1])
                print(f"  {unit}.{port} {level} {' '.join(inputs) or '-'}")
    print()
    print("Paths between units that leave such an output or pass top-level glue (depth)")
    for (unit, port), sources in sorted(feeds.items()):
        for source_unit, source_port, glue in sorted(sources):
            level = output_depth(source_unit, source_port) + glue
            if level:
                found[(unit, "input", port)] = max(level, found.get((unit, "input", port), 0))
                through = " through top-level glue" if glue else ""
                print(f"  {source_unit}.{source_port} -> {unit}.{port} {level}{through}")
    print()

    # A later budget than the depth gives is allowed on an output whose
    # receivers end in flops, with the same depth at both ends, because no
    # later path starts from it
    table = sdc_table(sys.argv[2])
    late = set()
    for (unit, direction, port), budget in table.items():
        if direction != "output" or budget <= found.get((unit, direction, port), 0):
            continue
        receivers = [key for key, sources in feeds.items()
                     if any((source_unit, source_port) == (unit, port)
                            for source_unit, source_port, _ in sources)]
        if receivers and all(
                table.get((receiver, "input", name)) == budget and
                not any(name in inputs for _, inputs in outputs[receiver].values())
                for receiver, name in receivers):
            late.add((unit, "output", port))
            late.update((receiver, "input", name) for receiver, name in receivers)
            print(f"Later budget, receivers end in flops: {unit}.{port} depth {budget}")
    status = 0
    for key in sorted(set(found) | set(table)):
        if key in late:
            continue
        if found.get(key) != table.get(key):
            print(f"MISMATCH {' '.join(key)}: RTL depth {found.get(key, 0)}, SDC depth {table.get(key, 0)}")
            status = 1
    print("unit-ports: FAILED, the SDC table does not match the RTL" if status else
          "unit-ports: the SDC table matches the RTL")
    return status


if __name__ == "__main__":
    sys.exit(main())
