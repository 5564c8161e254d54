#!/usr/bin/env python3
"""Summarize the probes over the measured window of a harness log."""

import re
import sys

OUT_REASONS = [
    ("cap", "1 no credit free under the cap"),
    ("held", "2 credited cells held down at their ports"),
    ("ungranted", "3 credited cells released, not granted"),
    ("central", "4 cells in VOMQs or launch, not yet due"),
    ("loop", "5 cells at the ingress, cap free (plane and loop)"),
    ("om", "6 cells in the OM buffer or egress"),
    ("other", "7 none of the above"),
]
PAIR_CODES = [
    ("granted", "3a pair granted in this decision"),
    ("ranking", "3b lost to another pair of its class (ranking)"),
    ("class", "3c lost to a pair of another class (class policy)"),
    ("rule", "3d lone flow kept out, VOMQ not empty"),
    ("full", "3e VOMQ at its limit"),
    ("inflight", "3f reported cells taken by grants in flight"),
    ("unreported", "3g not yet in the port's report"),
]
PORT_REASONS = [
    ("held", "every credited flow held down"),
    ("unreported", "released cells not yet in the report"),
    ("inflight", "reported cells taken by grants in flight"),
    ("rule", "lone flow kept out, VOMQ not empty"),
    ("full", "VOMQ at its limit"),
    ("void", "granted, void at the pick"),
]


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

    # Merge the probe lines of each report cycle
    reports = {}
    for line in text.splitlines():
        if not line.startswith("PROBE "):
            continue
        fields = line.split()[1:]
        if len(fields) % 2:
            sys.exit("probe_summary: unparsed line: " + line)
        values = {fields[n]: int(fields[n + 1]) for n in range(0, len(fields), 2)}
        reports.setdefault(values["cycle"], {}).update(values)
    inside = [reports[c] for c in sorted(reports) if begin <= c <= end]
    if len(inside) < 2:
        sys.exit("probe_summary: fewer than two probe reports in the window")
    a, b = inside[0], inside[-1]
    missing = [key for key in b if key not in a]
    if missing:
        sys.exit("probe_summary: report fields missing at the window start: " + " ".join(missing))
    d = {key: b[key] - a[key] for key in b}
    slots = d["port_slots"]
    grants = d["grants"]
    outs = d["out_slots"]
    if slots <= 0 or outs <= 0:
        sys.exit("probe_summary: no port-slots or output-slots in the window")

    print("PROBE %s: cycles %d to %d, %d port-slots, %d output-slots"
          % (start.group(2), a["cycle"], b["cycle"], slots, outs))
    print("  grants per port-slot %.4f, into a non-empty VOMQ %.4f, mean q %.2f"
          % (grants / slots, d["busy"] / slots, d["qsum"] / max(grants, 1)))
    print("  no grant: nothing launchable reported %.4f, all taken by grants in flight %.4f, "
          "lone flow and VOMQ not empty %.4f, VOMQ full %.4f"
          % (d["unreported"] / slots, d["in_flight"] / slots, d["lone_flow"] / slots,
             d["vomq_full"] / slots))
    print("  ingress: threshold drops %d, buffer-full drops %d, mean backlog %.1f cells per port"
          % (d["thr_drops"], d["full_drops"], d["backlog_sum"] / max(d["samples"], 1)))

    # Output-slots idle while cells for the output wait
    print("  share of output-slots, idle while cells for the output wait, by first reason")
    print("    %-52s %.4f" % ("all reasons", d["out_waiting"] / outs))
    for key, label in OUT_REASONS:
        print("    %-52s %.4f" % (label, d["first_" + key] / outs))
        if key == "ungranted":
            for code, name in PAIR_CODES:
                print("    %-52s %.4f" % (name, d["un_" + code] / outs))
    print("  share of output-slots, idle while cells wait, with each reason present")
    for key, label in OUT_REASONS[:-1]:
        print("    %-52s %.4f" % (label, d["present_" + key] / outs))
    print("    %-52s %.4f" % ("1 with requests at the credit scheduler", d["cap_pending"] / outs))

    # Credit concentration and the share counts of the credit schedulers
    share_slots = d["share_slots"]
    cap_slots = d["share_cap_slots"]
    if share_slots <= 0:
        sys.exit("probe_summary: no share samples in the window")
    print("  credit concentration, means per output-slot")
    print("    %-52s %.1f" % ("ports holding credited cells, under reason 1",
                              d["credited_ports_cap"] / max(d["first_cap"], 1)))
    print("    %-52s %.1f" % ("ports holding credited cells, idle with cells waiting",
                              d["credited_ports_waiting"] / max(d["out_waiting"], 1)))
    print("    %-52s %.2f" % ("sources with a share count", d["share_holders_all"] / share_slots))
    print("    %-52s %.2f" % ("largest share count", d["share_max_all"] / share_slots))
    print("    %-52s %.4f" % ("output-slots at the cap", cap_slots / share_slots))
    print("    %-52s %.2f" % ("at the cap, sources with a share count",
                              d["share_holders_cap"] / max(cap_slots, 1)))
    print("    %-52s %.1f" % ("at the cap, sum of the share counts",
                              d["share_counted_cap"] / max(cap_slots, 1)))
    print("    %-52s %.2f" % ("at the cap, largest share count", d["share_max_cap"] / max(cap_slots, 1)))
    print("    %-52s %.2f" % ("at the cap, sources at or over the share",
                              d["share_over_cap"] / max(cap_slots, 1)))
    print("    %-52s %.1f" % ("at the cap, idle credits parked", d["share_parked_cap"] / max(cap_slots, 1)))
    print("    %-52s %.1f" % ("outstanding credits", d["outstanding_sum"] / share_slots))
    print("    %-52s %.2f" % ("egress level, cells", d["egress_level_sum"] / share_slots))
    print("  share of output-slots with a candidate at the credit scheduler")
    cand = max(d["candidate_slots"], 1)
    print("    %-52s %.4f" % ("output-slots with a candidate", d["candidate_slots"] / share_slots))
    print("    %-52s %.4f" % ("credit issued", d["candidate_granted"] / cand))
    print("    %-52s %.4f" % ("none, at the cap", d["candidate_cap"] / cand))
    print("    %-52s %.4f" % ("none, no pacing token", d["candidate_token"] / cand))
    print("    %-52s %.4f" % ("none, stopped or not running", d["candidate_other"] / cand))
    grants = max(d["share_grants"], 1)
    print("  share of credit grants")
    print("    %-52s %.4f" % ("to a source over the share by its flag", d["share_grants_over"] / grants))
    print("    %-52s %.4f" % ("of them past the share by the source bound", d["share_grants_fair"] / grants))
    print("    %-52s %.4f" % ("of them past the share by the class bound", d["share_grants_debt"] / grants))
    print("    %-52s %.4f" % ("under by its flag, at or over by its count", d["share_grants_stale"] / grants))

    # Port-slots with a credited cell and no launch
    print("  share of port-slots, credited cell and no launch, by first reason")
    print("    %-52s %.4f" % ("port-slots with a credited cell", d["port_credited"] / slots))
    total = sum(d["port_" + key] for key, _ in PORT_REASONS)
    print("    %-52s %.4f" % ("all reasons", total / slots))
    for key, label in PORT_REASONS:
        print("    %-52s %.4f" % (label, d["port_" + key] / slots))


if __name__ == "__main__":
    main()
