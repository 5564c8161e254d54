#!/usr/bin/env python3
"""Table of the full-size synthesis results"""

import re
import sys
from pathlib import Path

BUDGET = 40000


def main():
    out, results, designs = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3:]
    rows = []
    failed = []
    for design in designs:
        status = (results / design).read_text().split("\n")[0] if (results / design).exists() else "fail"
        summary = out / design / "summary.txt"
        fields = {}
        if summary.exists():
            for line in summary.read_text().splitlines():
                key, _, value = line.partition(" ")
                fields.setdefault(key, []).append(value.strip())
        if status != "pass" or "cells" not in fields or "wns_ps" not in fields:
            failed.append(design)
        cells = int(fields["cells"][0]) if "cells" in fields else None
        macros = ", ".join(fields.get("pdk_macro", [])) or "none"
        rows.append((design, cells, fields.get("flops", ["-"])[0], macros,
                     fields.get("wns_ps", ["-"])[0], fields.get("worst_group", ["-"])[0], status))

    # Print one line per design
    print(f"{'design':<22}{'cells':>9}{'flops':>8}  {'wns ps':>8}  {'group':<8} {'status':<6} macros")
    for design, cells, flops, macros, wns, group, status in rows:
        over = "*" if cells and cells > BUDGET else " "
        shown = f"{cells:,}{over}" if cells is not None else "-"
        print(f"{design:<22}{shown:>9}{flops:>8}  {wns:>8}  {group:<8} {status:<6} {macros}")
    print(f"* over the leaf budget of {BUDGET:,} cells")
    for design in failed:
        print(f"table: {design} did not pass")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
