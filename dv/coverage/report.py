#!/usr/bin/env python3
"""Coverage report of the RTL from the Verilator coverage databases."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
THRESHOLD = 90.0
RESULTS = ("line", "branch", "points")


def read_table(path, columns):
    """Read a tab-separated table, skipping comments and blank lines."""
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != columns or not all(field.strip() for field in fields):
                raise ValueError(f"{path}:{number}: expected {columns} tab-separated fields")
            rows.append(fields)
    return rows


def parse_dat(path):
    """Yield (fields, count) for every point of a coverage database."""
    with open(path, encoding="latin-1") as dat:
        for text in dat:
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                if text.startswith("#") or not text.strip():
                    continue
                raise ValueError(f"{path}: unparsed line {text[:60]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def write_point(out, fields, count):
    key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
    out.write(f"C '{key}' {count}\n")


def point_kind(fields):
    return fields.get("t", "")


def user_name(fields):
    """Name a user point by its label, or a covergroup bin by its path."""
    if point_kind(fields) == "covergroup":
        return fields.get("h", "")
    return fields.get("o", "")


def excluded_lines(exclusions):
    """Source lines of rtl/ that the exclusions name, with their reasons."""
    lines = []
    for folder, _, names in sorted(os.walk("rtl")):
        for name in sorted(names):
            path = os.path.join(folder, name)
            rules = [row for row in exclusions if fnmatch.fnmatch(path, row[0])]
            if not rules:
                continue
            with open(path, encoding="utf-8", errors="replace") as source:
                text = source.read().split("\n")
            for rule in rules:
                start, _, end = rule[1].partition(" ... ")
                number = 0
                while number < len(text):
                    if re.search(start, text[number]):
                        last = number
                        if end:
                            while last < len(text) - 1 and not re.search(end, text[last]):
                                last += 1
                        lines.append((path, number + 1, last + 1, rule[2]))
                        number = last
                    number += 1
    return sorted(lines)


def write_vlt(path, exclusions):
    """Turn coverage off on the excluded lines, so that the models never carry their points."""
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as vlt:
        vlt.write("`verilator_config\n")
        for source, first, last, _ in excluded_lines(exclusions):
            vlt.write(f'coverage_off -file "{source}" -lines {first}-{last}\n')


def prepare(dats, work, exclusions, log):
    """Drop excluded points and merge instances of one source point."""
    os.makedirs(work, exist_ok=True)
    prepared = []
    excluded = {}
    ranges = excluded_lines(exclusions)
    for dat in dats:
        target = os.path.join(work, os.path.basename(dat))
        with open(target, "w", encoding="latin-1") as out:
            out.write("# SystemC::Coverage-3\n")
            for fields, count in parse_dat(dat):
                if point_kind(fields) in ("line", "branch"):
                    path = fields.get("f", "")
                    number = int(fields.get("l", "0"))
                    rule = next((row for row in ranges if row[0] == path and row[1] <= number <= row[2]), None)
                    if rule:
                        excluded[(path, number)] = rule[3]
                        continue
                    # Count a point once per source location, hit if any instance of any
                    # parameterization hits it
                    fields = {name: value for name, value in fields.items() if name != "h"}
                    fields["page"] = re.sub(r"__.*$", "", fields.get("page", ""))
                write_point(out, fields, count)
        prepared.append(target)
    log(f"coverage: {len(excluded)} source points excluded")
    return prepared, excluded


def run(command, log):
    log("coverage: " + " ".join(command[:4]) + (" ..." if len(command) > 4 else ""))
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL)


def read_info(path, prefix):
    """Per-file (hit, total) from an lcov file, for files under prefix."""
    figures = {}
    current = None
    with open(path) as info:
        for text in info:
            text = text.strip()
            if text.startswith("SF:"):
                name = os.path.relpath(text[3:]) if os.path.isabs(text[3:]) else text[3:]
                current = name if name.startswith(prefix) else None
                if current:
                    figures.setdefault(current, [0, 0, 0, 0])
            elif current and text.startswith("DA:"):
                count = int(text.split(",")[1])
                figures[current][0] += count > 0
                figures[current][1] += 1
            elif current and text.startswith("BRDA:"):
                count = text.split(",")[3]
                figures[current][2] += count not in ("-", "0")
                figures[current][3] += 1
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vlt", help="write the Verilator configuration of the exclusions and stop")
    parser.add_argument("--out")
    parser.add_argument("--results")
    parser.add_argument("dats", nargs="*")
    args = parser.parse_args()

    if args.vlt:
        write_vlt(args.vlt, read_table(os.path.join(HERE, "exclusions.tsv"), 3))
        return 0
    if not (args.out and args.results and args.dats):
        parser.error("--out, --results and the databases are required")

    os.makedirs(args.out, exist_ok=True)
    report_lines = []

    def log(text):
        print(text, flush=True)
        report_lines.append(text)

    outcome = {name: "fail" for name in RESULTS}
    try:
        outcome = report(args, log)
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        log(f"coverage: FAIL could not report: {error}")
    finally:
        os.makedirs(args.results, exist_ok=True)
        for name in RESULTS:
            with open(os.path.join(args.results, name), "w") as result:
                result.write(outcome[name] + "\n")
        with open(os.path.join(args.out, "report.txt"), "w") as report_file:
            report_file.write("\n".join(report_lines) + "\n")
    print(f"coverage: report in {os.path.join(args.out, 'report.txt')}")
    return 0 if all(outcome[name] == "pass" for name in RESULTS) else 1


def report(args, log):
    outcome = {name: "fail" for name in RESULTS}
    exclusions = read_table(os.path.join(HERE, "exclusions.tsv"), 3)
    plan = read_table(os.path.join(HERE, "points.tsv"), 3)
    missed_list = read_table(os.path.join(HERE, "missed.tsv"), 2)

    # Every test of the run must have left its database
    present = [dat for dat in args.dats if os.path.isfile(dat)]
    absent = [dat for dat in args.dats if not os.path.isfile(dat)]
    for dat in absent:
        log(f"coverage: FAIL no database from {os.path.basename(dat)}")
    if not present:
        return outcome
    log(f"coverage: merging {len(present)} databases")

    prepared, _ = prepare(present, os.path.join(args.out, "work"), exclusions, log)
    merged = os.path.join(args.out, "merged.dat")
    run(["verilator_coverage", "--write", merged] + prepared, log)
    line_info = os.path.join(args.out, "line.info")
    branch_info = os.path.join(args.out, "branch.info")
    run(["verilator_coverage", "--filter-type", "line", "--write-info", line_info, merged], log)
    run(["verilator_coverage", "--filter-type", "branch", "--write-info", branch_info, merged], log)

    # Line and branch figures of rtl/
    lines = read_info(line_info, "rtl/")
    branches = read_info(branch_info, "rtl/")
    files = sorted(set(lines) | set(branches))
    if not files:
        log("coverage: FAIL no rtl/ file in the database")
        return outcome
    log("")
    log(f"{'File':44} {'Lines':>15} {'Branches':>15}")
    totals = [0, 0, 0, 0]
    for name in files:
        line_hit, line_all = lines.get(name, [0, 0, 0, 0])[:2]
        branch_hit, branch_all = branches.get(name, [0, 0, 0, 0])[2:]
        totals = [totals[0] + line_hit, totals[1] + line_all, totals[2] + branch_hit, totals[3] + branch_all]
        log(f"{name:44} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
            f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    unmeasured = sorted(os.path.join(folder, name) for folder, _, names in os.walk("rtl")
                        for name in names if name.endswith(".sv") and os.path.join(folder, name) not in files)
    if unmeasured:
        log(f"no points (declarations, or every point excluded): {' '.join(unmeasured)}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    log(f"{'Total':44} {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}% {totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}%")
    log("")

    # Exclusions applied
    for path, first, last, reason in excluded_lines(exclusions):
        lines_named = f"{first}" if first == last else f"{first}-{last}"
        log(f"excluded {path}:{lines_named}: {reason}")
    log("")

    ok = not absent
    outcome["line"] = "pass" if ok and line_total >= THRESHOLD else "fail"
    outcome["branch"] = "pass" if ok and branch_total >= THRESHOLD else "fail"
    log(f"coverage: lines {line_total:.1f}% ({outcome['line']}), branches {branch_total:.1f}% "
        f"({outcome['branch']}), threshold {THRESHOLD:.0f}%")

    # Cover points, with the tests that hit each
    points = {}
    others = 0
    for fields, count in parse_dat(merged):
        if point_kind(fields) not in ("user", "covergroup"):
            continue
        if not fields.get("f", "").startswith("dv/coverage/"):
            others += 1
            continue
        name = user_name(fields)
        points[name] = points.get(name, 0) + count
    hit_by = {name: [] for name in points}
    for dat in prepared:
        test = os.path.basename(dat)[:-len(".dat")]
        for fields, count in parse_dat(dat):
            name = user_name(fields)
            if count and name in hit_by and test not in hit_by[name]:
                hit_by[name].append(test)

    points_ok = ok
    log("")
    for pattern, description, _ in plan:
        matched = sorted(name for name in points if re.fullmatch(pattern, name))
        if not matched:
            log(f"point FAIL {pattern}: not in the database ({description})")
            points_ok = False
            continue
        missed = [name for name in matched if points[name] == 0]
        tests = sorted({test for name in matched for test in hit_by[name]})
        state = "hit" if not missed else f"missed {len(missed)} of {len(matched)}"
        log(f"point {pattern}: {state}, {sum(points[name] for name in matched)} hits"
            f"{', by ' + ' '.join(tests) if tests else ''}")
        for name in missed:
            reason = next((row[1] for row in missed_list if re.fullmatch(row[0], name)), None)
            if reason:
                log(f"  missed {name}: listed, {reason}")
            else:
                log(f"  missed {name}: FAIL, not listed in dv/coverage/missed.tsv")
                points_ok = False
    unplanned = sorted(name for name in points if not any(re.fullmatch(row[0], name) for row in plan))
    for name in unplanned:
        log(f"point FAIL {name}: not in dv/coverage/points.tsv")
        points_ok = False
    for pattern, _ in missed_list:
        if any(re.fullmatch(pattern, name) and points[name] for name in points):
            log(f"note: {pattern} is listed as missed but was hit")
    if others:
        log(f"note: {others} cover points of the RTL and testbenches are outside the plan and not checked")
    outcome["points"] = "pass" if points_ok else "fail"
    log(f"coverage: cover points {outcome['points']}")
    return outcome


if __name__ == "__main__":
    sys.exit(main())
