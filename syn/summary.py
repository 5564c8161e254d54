#!/usr/bin/env python3
"""Block synthesis summary"""

import re
import sys


def fail(message):
    print(f"summary: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as text:
            return text.read()
    except OSError:
        fail(f"missing {path}")


def main():
    block, out = sys.argv[1], sys.argv[2]
    stat = read(f"{out}/stat.txt")
    sta = read(f"{out}/sta.txt")
    rams = read(f"{out}/ram.txt")

    # Read cells and area
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\?\S+': ([\d.]+)", stat)
    seq = re.search(r"used for sequential elements: ([\d.]+)", stat)
    flops = sum(int(n) for n in re.findall(r"^\s*(\d+)\s+\S+\s+(?:DFF|ASYNC_DFF)\S*$", stat, re.M))
    if not (cells and area and seq):
        fail("cannot read cells and area from stat.txt")

    # Read the worst setup path of each group
    paths = []
    for match in re.finditer(r"Startpoint: (.*?)\nEndpoint: (.*?)\nPath Group: (\S+)\nPath Type: max\n"
                             r"(.*?)data arrival time(.*?)(-?[\d.]+)\s+slack", sta, re.S):
        start, end, group, arrival, _, slack = match.groups()
        stages = re.findall(r"^\s*\d+\s+[\d.]+\s+[\d.]+\s+[v^] \S+ \((\S+)\)$", arrival, re.M)
        stages = [cell for cell in stages if cell not in ("in", "out")]
        # Leave out the launching flop or RAM
        launched = "input port" not in start
        logic = stages[1:] if launched else stages
        buffers = sum(1 for cell in logic if cell.startswith("BUF"))
        paths.append((float(slack), group, " ".join(start.split()), " ".join(end.split()),
                      len(logic), buffers))
    slack = re.search(r"^worst slack max (-?[\d.]+)", sta, re.M)
    tns = re.search(r"^tns max (-?[\d.]+)", sta, re.M)
    violators = re.search(r"^violating endpoints (\d+)", sta, re.M)
    if not (paths and slack and tns and violators):
        fail("cannot read the worst paths from sta.txt")
    unconstrained = re.search(r"unconstrained|no clock|Warning: There (?:is|are) \d+ ", sta)
    worst = min(paths)
    if abs(worst[0] - float(slack.group(1))) > 0.2:
        fail("worst group path does not match the worst slack")

    print(f"block            {block}")
    print(f"cells            {cells.group(1)}")
    print(f"flops            {flops}")
    print(f"area_um2         {float(area.group(1)):.1f}")
    print(f"seq_area_um2     {float(seq.group(1)):.1f}")
    for count, macro in re.findall(r"^\s*(\d+)\s+-\s+(fake\S+)$", stat, re.M):
        print(f"{'pdk_macro':<17}{count} x {macro}")
    for line in rams.splitlines():
        kind = "flop_memory" if line.endswith("becomes flops") else "ram_macro"
        print(f"{kind:<17}{line.removeprefix('ram: ')}")
    print(f"wns_ps           {float(slack.group(1)):.1f}")
    print(f"tns_ps           {float(tns.group(1)):.1f}")
    print(f"violating        {violators.group(1)}")
    print(f"worst_group      {worst[1]}")
    print(f"worst_start      {worst[2]}")
    print(f"worst_end        {worst[3]}")
    print(f"worst_depth      {worst[4]} cells, {worst[5]} of them buffers")
    for path in sorted(paths, key=lambda p: p[1]):
        print(f"group            {path[1]} slack {path[0]:.1f} depth {path[4]} ({path[5]} buffers), "
              f"{path[2]} to {path[3]}")
    if unconstrained:
        print(f"check_setup      {unconstrained.group(0)}")
    print("PASS" if float(slack.group(1)) >= 0 else "FAIL timing")


if __name__ == "__main__":
    main()
