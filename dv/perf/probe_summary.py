#!/usr/bin/env python3
"""Summarize the allocator and ingress probes over the measured window of a harness log."""

import re
import sys


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: probe_summary.py HARNESS_LOG")
    text = open(sys.argv[1]).read()

    # Find the measured window from the harness notes
    start = re.search(r"\[\s*(\d+)\] pattern (\S+) at load \S+: (\d+) warm-up slots", text)
    progress = re.findall(r"\[\s*(\d+)\]\s+\d+ slots, \d+ delivered", text)
    if not start or not progress:
        sys.exit("probe_summary: no measured window in " + sys.argv[1])
    begin = int(start.group(1)) + 2 * int(start.group(3))
    end = int(progress[-1])

    # Take the first and last probe report inside the window
    probes = []
    for line in text.splitlines():
        if line.startswith("PROBE "):
            fields = line.split()[1:]
            probes.append({fields[n]: int(fields[n + 1]) for n in range(0, len(fields), 2)})
    inside = [p for p in probes if begin <= p["cycle"] <= end]
    if len(inside) < 2:
        sys.exit("probe_summary: fewer than two probe reports in the window")
    a, b = inside[0], inside[-1]
    d = {key: b[key] - a[key] for key in a}
    slots = d["port_slots"]
    grants = d["grants"]

    print("PROBE %s: cycles %d to %d, %d port-slots" % (start.group(2), a["cycle"], b["cycle"], slots))
    print("  grants per port-slot %.4f, into a non-empty VOMQ %.4f, mean q %.2f"
          % (grants / slots, d["busy"] / slots, d["qsum"] / max(grants, 1)))
    print("  no grant: nothing launchable reported %.4f, all taken by grants in flight %.4f, "
          "lone flow and VOMQ not empty %.4f, VOMQ full %.4f"
          % (d["unreported"] / slots, d["in_flight"] / slots, d["lone_flow"] / slots,
             d["vomq_full"] / slots))
    print("  ingress: threshold drops %d, buffer-full drops %d, mean backlog %.1f cells per port"
          % (d["thr_drops"], d["full_drops"], d["backlog_sum"] / max(d["samples"], 1)))


if __name__ == "__main__":
    main()
