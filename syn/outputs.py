#!/usr/bin/env python3
"""Find the ports of a unit that do not meet a flop straight away"""

import json
import sys
from collections import defaultdict

# Cells whose outputs are registered
FLOPS = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
         "$dffsre", "$aldff", "$aldffe", "$ff", "$_DFF", "$_SDFF", "$_DFFE", "$_SDFFE",
         "$_SDFFCE", "$_DFFSR", "$_DFFSRE", "$_ALDFF", "$_ALDFFE")

# Flop pins that take a data value at the clock edge
FLOP_DATA_PINS = ("D", "EN", "SRST")

# Memory pins sampled at a clock edge when the port is clocked
MEMORY_READ_PINS = ("RD_ADDR", "RD_EN", "RD_SRST", "RD_ARST")
MEMORY_WRITE_PINS = ("WR_ADDR", "WR_DATA", "WR_EN")


def driver_kind(cell, port, bit, module):
    """Name what drives an output bit: flop, macro, memory or logic"""
    kind = cell["type"]
    if kind.startswith(FLOPS):
        return "flop"
    if kind in ("$mem_v2",):
        width = int(cell["parameters"]["WIDTH"], 2)
        index = cell["connections"]["RD_DATA"].index(bit) // width
        enables = cell["parameters"]["RD_CLK_ENABLE"]
        return "memory" if enables[::-1][index] == "1" else "logic"
    if not kind.startswith("$"):
        # A platform macro registers its read data
        return "macro"
    return "logic"


def clocked_port(cell, pin, bit, ports_param, enable_param):
    """Tell whether a memory pin bit belongs to a clocked port"""
    count = int(cell["parameters"][ports_param], 2)
    bits = cell["connections"][pin]
    if count == 0 or not bits:
        return False
    index = bits.index(bit) // (len(bits) // count)
    return cell["parameters"][enable_param][::-1][index] == "1"


def load_kind(cell, pin, bit):
    """Name what an input bit meets: a flop, macro or memory pin, or logic"""
    kind = cell["type"]
    if kind.startswith(FLOPS):
        return "flop" if pin in FLOP_DATA_PINS else "clock or reset"
    if kind == "$mem_v2":
        if pin in MEMORY_READ_PINS and clocked_port(cell, pin, bit, "RD_PORTS", "RD_CLK_ENABLE"):
            return "memory"
        if pin in MEMORY_WRITE_PINS and clocked_port(cell, pin, bit, "WR_PORTS", "WR_CLK_ENABLE"):
            return "memory"
        return "logic"
    if not kind.startswith("$"):
        return "macro"
    return "logic"


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    every_port = open(sys.argv[3], "a") if len(sys.argv) > 3 else None
    design = json.load(open(netlist))
    module = design["modules"][top]

    # Map every driven bit to its cell, and every read bit to its loads
    drivers = {}
    loads = defaultdict(list)
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            for bit in bits:
                if directions.get(port) == "output":
                    drivers[bit] = (name, cell, port)
                else:
                    loads[bit].append((cell, port))
    inputs = set()
    output_bits = set()
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            inputs.update(port["bits"])
        else:
            output_bits.update(port["bits"])

    # Find the inputs that reach each logic cell with no flop between
    port_of = {bit: name for name, port in module["ports"].items()
               if port["direction"] == "input" for bit in port["bits"]}
    reach = {}

    # The stored words of a memory with a clocked write are state, so only the
    # address of an unclocked read passes through it
    def cell_inputs(name):
        cell = module["cells"][name]
        return [bit for pin, bits in cell["connections"].items()
                if cell["port_directions"].get(pin) != "output"
                and (cell["type"] != "$mem_v2" or pin == "RD_ADDR") for bit in bits]

    def logic_driver(bit):
        if bit in port_of or bit not in drivers:
            return None
        name, cell, pin = drivers[bit]
        return name if driver_kind(cell, pin, bit, module) == "logic" else None

    def reach_of(name):
        walk = [(name, iter(cell_inputs(name)))]
        active = {name}
        while walk:
            current, pending = walk[-1]
            bit = next(pending, None)
            if bit is not None:
                other = logic_driver(bit)
                if other is not None and other not in reach and other not in active:
                    active.add(other)
                    walk.append((other, iter(cell_inputs(other))))
                continue
            found = set()
            for bit in cell_inputs(current):
                if bit in port_of:
                    found.add(port_of[bit])
                elif logic_driver(bit) is not None:
                    found |= reach.get(logic_driver(bit), set())
            reach[current] = found
            active.discard(current)
            walk.pop()
        return reach[name]

    def inputs_behind(bit):
        if bit in port_of:
            return {port_of[bit]}
        name = logic_driver(bit)
        if name is None:
            return set()
        return reach[name] if name in reach else reach_of(name)

    # Find the inputs that reach a falling-edge flop, directly or through logic
    falling = set()
    for name, cell in module["cells"].items():
        polarity = cell["parameters"].get("CLK_POLARITY")
        if not cell["type"].startswith(FLOPS) or polarity is None or int(polarity, 2) != 0:
            continue
        for pin, bits in cell["connections"].items():
            if pin != "CLK" and cell["port_directions"].get(pin) != "output":
                for bit in bits:
                    falling |= inputs_behind(bit)

    # Classify every output bit by its driver and every input bit by its loads
    found = defaultdict(lambda: defaultdict(int))
    through = defaultdict(set)
    total = 0
    for name, port in sorted(module["ports"].items()):
        for bit in port["bits"]:
            if port["direction"] == "input":
                kinds = {load_kind(cell, pin, bit) for cell, pin in loads[bit]}
                if bit in output_bits:
                    kinds.add("logic")
                kinds.discard("clock or reset")
                if not kinds:
                    kind = "unused"
                elif kinds <= {"flop", "macro", "memory"}:
                    kind = "flop"
                else:
                    kind = "logic"
                found[name][kind] += 1
                continue
            total += 1
            if bit in ("0", "1", "x", "z"):
                kind = "constant"
            elif bit in inputs:
                kind = "input"
                through[name] |= inputs_behind(bit)
            elif bit in drivers:
                cell_name, cell, cell_port = drivers[bit]
                kind = driver_kind(cell, cell_port, bit, module)
                through[name] |= inputs_behind(bit) - {"clk_i", "rst_ni"}
            else:
                kind = "undriven"
            found[name][kind] += 1

    # Report the outputs that are not all registered, and every port if asked
    flagged = 0
    outputs = 0
    for name in sorted(found):
        kinds = found[name]
        direction = module["ports"][name]["direction"]
        bad = {kind: count for kind, count in kinds.items() if kind not in ("flop", "macro", "memory", "unused")}
        detail = ", ".join(f"{count} {kind}" for kind, count in sorted(bad.items()))
        width = sum(kinds.values())
        if direction == "output":
            outputs += 1
            if bad:
                flagged += 1
                print(f"{top}\t{name}\t{width}\t{detail}")
        if every_port:
            state = "logic" if bad else "registered"
            behind = ",".join(sorted(through[name])) or "-"
            fall = "falling" if name in falling else "-"
            every_port.write(f"{top}\t{direction}\t{name}\t{width}\t{state}\t{detail or '-'}\t{behind}\t{fall}\n")
    print(f"outputs: {top}, {outputs} output ports ({total} bits), {flagged} not straight from a flop",
          file=sys.stderr)


if __name__ == "__main__":
    main()
