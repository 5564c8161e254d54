#!/usr/bin/env python3
"""Draw the mutant lines and their faults into mutants.tsv."""
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED = "miskolc-sf mutant draw"

# Fixed operator list, tried in this order on a drawn line
CONTROL_OPS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    (r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    (r"(?<![=!<>])!(?=[\w(])", ""),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
]
DATA_OPS = [
    (r" \+ 1(?!\d)", " - 1"),
    (r" - 1(?!\d)", " + 1"),
    (r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    (r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
    (r"~(?=[\w(])", ""),
    (r"\+ 'd1", "- 'd1"),
]

# Unit test that must catch a fault in each file
TESTS = [
    (r"rtl/common/", "unit-common"),
    (r"rtl/ingress/msf_ingress_rx", "unit-ingress_rx"),
    (r"rtl/ingress/msf_voq_", "unit-voq_mgr"),
    (r"rtl/ingress/msf_(ingress_sched|isched_)", "unit-ingress_sched"),
    (r"rtl/central/msf_(slot_alloc|alloc_)", "unit-slot_alloc"),
    (r"rtl/central/msf_vomq_", "unit-vomq_bank"),
    (r"rtl/central/msf_clos_", "unit-clos_core"),
    (r"rtl/output/msf_om", "unit-om"),
    (r"rtl/output/msf_credit_", "unit-credit_sched"),
    (r"rtl/output/msf_egress", "unit-egress"),
    (r"rtl/regs/", "unit-regs"),
]

SKIP = re.compile(r"^\s*(//|localparam|parameter|input|output|typedef|import|module|"
                  r"endmodule|logic\b|genvar|function|endfunction|assert|assume|cover)")


def unit_files():
    files = []
    for area in ("common", "ingress", "central", "output", "regs"):
        folder = os.path.join(ROOT, "rtl", area)
        for name in sorted(os.listdir(folder)):
            if name.endswith(".sv") and name != "msf_pkg.sv":
                files.append(os.path.join("rtl", area, name))
    return files


def candidates():
    control, data = [], []
    for path in unit_files():
        in_sva = 0
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                line = text.rstrip("\n")
                if re.match(r"\s*`ifndef SYNTHESIS", line):
                    in_sva += 1
                    continue
                if in_sva and re.match(r"\s*`endif", line):
                    in_sva -= 1
                    continue
                code = line.split("//")[0]
                if in_sva or not code.strip() or SKIP.match(code):
                    continue
                for pattern, _ in CONTROL_OPS:
                    if re.search(pattern, code):
                        control.append(f"{path}:{number}")
                        break
                else:
                    for pattern, _ in DATA_OPS:
                        if re.search(pattern, code):
                            data.append(f"{path}:{number}")
                            break
    return control, data


def shuffle(items, count):
    seed_file = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write((SEED + "\n").encode() * 65536)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input=("\n".join(items) + "\n").encode(), capture_output=True,
                            check=True)
    return result.stdout.decode().split()


def mutate(path, number, operators):
    with open(os.path.join(ROOT, path)) as handle:
        line = handle.read().split("\n")[number - 1]
    code, sep, comment = line.partition("//")
    for pattern, replacement in operators:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():] + sep + comment
            return line, new
    return None


def test_for(path):
    for pattern, test in TESTS:
        if re.search(pattern, path):
            return test
    raise SystemExit(f"draw: no test for {path}")


def main():
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [row for row in handle.read().splitlines()[1:] if row]
    if existing and "--add" not in sys.argv:
        raise SystemExit("draw: mutants.tsv exists; later draws only add rows (use --add)")
    taken = {row.split("\t")[1] + ":" + row.split("\t")[2] for row in existing}
    control, data = candidates()
    control = [item for item in control if item not in taken]
    data = [item for item in data if item not in taken]
    count = int(os.environ.get("MUTANTS", "30"))
    print(f"draw: {len(control)} control and {len(data)} other candidate lines")
    rows = []
    for kind, pool, operators in (("control", control, CONTROL_OPS), ("data", data, DATA_OPS)):
        for item in shuffle(pool, count // 2):
            path, number = item.rsplit(":", 1)
            old, new = mutate(path, int(number), operators)
            rows.append((kind, path, number, old.strip(), new.strip(), test_for(path)))
    start = max((int(row.split("\t")[0][1:]) for row in existing), default=0)
    with open(TABLE, "a" if existing else "w") as handle:
        if not existing:
            handle.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        for offset, (kind, path, number, old, new, test) in enumerate(rows):
            handle.write(f"M{start + offset + 1:02d}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test}\n")
    print(f"draw: wrote {len(rows)} rows to {os.path.relpath(TABLE, ROOT)}")


if __name__ == "__main__":
    main()
