#!/usr/bin/env python3
"""List the distinct units below a top module"""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_list(path):
    files = []
    for line in (ROOT / path).read_text().split("\n"):
        words = line.split()
        if not words:
            continue
        if words[0] == "-f":
            files += read_list(words[1])
        else:
            files.append(words[0])
    return files


def main():
    top = sys.argv[1] if len(sys.argv) > 1 else "msf_fabric_cell"

    # Read every module and the modules it instantiates
    children = {}
    outputs = set()
    for path in read_list("rtl/fabric_cell.f") + ["rtl/top/msf_fabric_cell_16.sv"]:
        text = re.sub(r"//.*", "", (ROOT / path).read_text())
        for body in re.finditer(r"^\s*module\s+(\w+)(.*?)^\s*endmodule", text, re.M | re.S):
            found = re.findall(r"^\s*(msf_\w+)\s*(?:#\s*\(|\w+\s*\()", body.group(2), re.M)
            children[body.group(1)] = [name for name in dict.fromkeys(found) if name != body.group(1)]
            if re.search(r"^\s*output\b", body.group(2), re.M):
                outputs.add(body.group(1))
    if top not in children:
        print(f"units: no module {top}", file=sys.stderr)
        sys.exit(1)

    # Walk down from the top and leave out the shared pieces and the
    # checkers, which have no outputs
    shared = {Path(path).stem for path in read_list("rtl/common.f")}
    order = []
    pending = [top]
    while pending:
        name = pending.pop(0)
        for child in children.get(name, []):
            if child not in shared and child not in order:
                if child not in children:
                    print(f"units: {name} instantiates unknown module {child}", file=sys.stderr)
                    sys.exit(1)
                if child in outputs:
                    order.append(child)
                pending.append(child)
    print("\n".join(order))


if __name__ == "__main__":
    main()
