#!/usr/bin/env python3
"""Find the output bits of a unit that do not come straight from a flop"""

import json
import sys
from collections import defaultdict

# Cells whose outputs are registered
FLOPS = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr",
         "$dffsre", "$aldff", "$aldffe", "$ff", "$_DFF", "$_SDFF", "$_DFFE", "$_SDFFE",
         "$_SDFFCE", "$_DFFSR", "$_DFFSRE", "$_ALDFF", "$_ALDFFE")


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


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    design = json.load(open(netlist))
    module = design["modules"][top]

    # Map every driven bit to its cell
    drivers = {}
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) == "output":
                for bit in bits:
                    drivers[bit] = (name, cell, port)
    inputs = set()
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            inputs.update(port["bits"])

    # Classify every output bit
    found = defaultdict(lambda: defaultdict(int))
    total = 0
    for name, port in sorted(module["ports"].items()):
        if port["direction"] != "output":
            continue
        for bit in port["bits"]:
            total += 1
            if bit in ("0", "1", "x", "z"):
                kind = "constant"
            elif bit in inputs:
                kind = "input"
            elif bit in drivers:
                cell_name, cell, cell_port = drivers[bit]
                kind = driver_kind(cell, cell_port, bit, module)
            else:
                kind = "undriven"
            found[name][kind] += 1

    # Report the ports that are not all registered
    flagged = 0
    for name in sorted(found):
        kinds = found[name]
        bad = {kind: count for kind, count in kinds.items() if kind not in ("flop", "macro", "memory")}
        if bad:
            flagged += 1
            detail = ", ".join(f"{count} {kind}" for kind, count in sorted(bad.items()))
            width = sum(kinds.values())
            print(f"{top}\t{name}\t{width}\t{detail}")
    print(f"outputs: {top}, {len(found)} output ports ({total} bits), {flagged} not straight from a flop",
          file=sys.stderr)


if __name__ == "__main__":
    main()
