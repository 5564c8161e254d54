#!/usr/bin/env python3
"""Hierarchical static timing of a synthesized block"""

import argparse
import os
import re
import resource
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent


def fail(message):
    print(f"sta-hier: {message}", flush=True)
    sys.exit(1)


def read_modules(netlist, top):
    """Return the text of every module and the modules that it instantiates.

    Every module below the top is renamed to a plain identifier, because the
    netlist reader escapes the brackets of an escaped name and the Liberty
    reader does not, so the two names would not match.
    """
    text = netlist.read_text()
    bodies = {}
    for match in re.finditer(r"^module\s+\\?(\S+?)\s*\(.*?^endmodule\s*$", text, re.M | re.S):
        bodies[match.group(1)] = match.group(0)
    plain = {name: name if name == top else safe(name) for name in bodies}
    if len(set(plain.values())) != len(plain):
        fail("two modules have the same plain name")

    # Rename each module and the modules it instantiates
    instance = re.compile(r"^(\s+)\\?(\S+)(\s+\\?\S+\s*\()$", re.M)
    modules = {}
    children = {}
    for name, body in bodies.items():
        found = {match[1] for match in instance.findall(body)} & set(bodies) - {name}
        body = re.sub(r"^module\s+\\?\S+?\s*\(", f"module {plain[name]} (", body, count=1)
        body = instance.sub(lambda match: match.group(1) + plain.get(match.group(2), match.group(2))
                            + match.group(3), body)
        modules[plain[name]] = body
        children[plain[name]] = sorted(plain[child] for child in found)
    return modules, children


def heights(children, top):
    """Give every module below the top its height over the leaves."""
    height = {}

    def visit(name, trail):
        if name in trail:
            fail(f"{name} instantiates itself")
        if name not in height:
            height[name] = 1 + max((visit(child, trail | {name}) for child in children[name]), default=-1)
        return height[name]

    visit(top, frozenset())
    return height


def safe(name):
    return re.sub(r"\W", "_", name)


def parse_report(path):
    """Read worst slack, total negative slack and violators of one run."""
    text = path.read_text() if path.exists() else ""
    errors = re.findall(r"^Error.*$", text, re.M)
    slack = re.search(r"^worst slack max (\S+)", text, re.M)
    tns = re.search(r"^tns max (\S+)", text, re.M)
    violators = re.search(r"^violating endpoints (\d+)", text, re.M)
    return text, errors, slack, tns, violators


def run_sta(script, report, env):
    """Run one OpenSTA session and return its status and time."""
    start = time.time()
    with open(report, "w") as log:
        status = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(HERE / script)],
                                stdout=log, stderr=subprocess.STDOUT, env=env).returncode
    return status, time.time() - start


def read_slews(paths):
    """Return the worst slew at every input pin of every child module."""
    worst = {}
    for path in paths:
        for line in path.read_text().splitlines():
            module, pin, slew = line.split()
            key = (module, pin)
            worst[key] = max(worst.get(key, 0.0), float(slew))
    slews = {}
    for (module, pin), slew in worst.items():
        slews.setdefault(module, []).append(f"{pin} {slew:.1f}")
    return slews


class Hierarchy:
    """Levels of one netlist and the files of their timing runs."""

    def __init__(self, top, netlist, out, jobs):
        self.top = top
        self.out = out
        self.dir = out / "hier"
        (self.dir / "models").mkdir(parents=True, exist_ok=True)
        self.jobs = jobs
        self.env = dict(os.environ)
        self.base_libs = self.env.get("SYN_LIBS", "").split()
        if not self.base_libs:
            fail("SYN_LIBS is empty")
        self.modules, self.children = read_modules(netlist, top)
        if top not in self.modules:
            fail(f"no module {top} in {netlist}")
        self.height = heights(self.children, top)
        self.below = sorted((name for name in self.height if name != top),
                            key=lambda name: (self.height[name], name))
        self.levels = max(self.height.values())
        self.slews = {}

    def files(self, module):
        name = module if module != self.top else "top"
        return name, self.dir / f"{name}.v", self.dir / f"{name}.txt", self.dir / "models" / f"{name}.lib"

    def run(self, module, record):
        """Time one module against the models of its children."""
        name, netlist, report, model = self.files(module)
        netlist.write_text(self.modules[module] + "\n")
        libs = self.base_libs + [str(self.files(child)[3]) for child in self.children[module]]
        env = dict(self.env, SYN_NETLIST=str(netlist), SYN_LIBS=" ".join(libs),
                   SYN_CHILD_CELLS=" ".join(self.children[module]))
        if record:
            env.update(SYN_SLEW_OUT=str(self.dir / f"{name}.slews"), SYN_SLEWS_ONLY="1")
        if module == self.top:
            return run_sta("sta.tcl", report, env)
        env.update(SYN_LEVEL_MODULE=module, SYN_LEVEL_MODEL=str(model), SYN_LEVEL_LIBRARY=name,
                   SYN_LEVEL_SLEW=self.env.get("SYN_LEVEL_SLEW", "20"))
        if module in self.slews:
            slews = self.dir / f"{name}.inslews"
            slews.write_text("\n".join(self.slews[module]) + "\n")
            env["SYN_LEVEL_SLEWS"] = str(slews)
        return run_sta("sta_level.tcl", report, env)

    def run_top(self):
        """Time the top level one block of inputs at a time and combine the reports."""
        name, netlist, report, _ = self.files(self.top)
        netlist.write_text(self.modules[self.top] + "\n")
        libs = self.base_libs + [str(self.files(child)[3]) for child in self.children[self.top]]
        env = dict(self.env, SYN_NETLIST=str(netlist), SYN_LIBS=" ".join(libs))

        def block(index):
            path = self.dir / f"top_block{index}.txt"
            status, seconds = run_sta("sta.tcl", path, dict(env, SYN_INPUT_BLOCK_INDEX=str(index)))
            text = path.read_text()
            if status != 0 or re.search(r"^Error", text, re.M) or "block done" not in text:
                print("\n".join(text.splitlines()[-10:]))
                fail(f"block {index} of the top level failed")
            print(f"sta-hier: top level, input block {index}, {seconds:.0f} s", flush=True)
            return text

        first = block(-1)
        count = re.search(r"^input blocks (\d+)", first, re.M)
        if not count:
            fail("the top level gave no input block count")
        with ThreadPoolExecutor(max_workers=self.jobs) as pool:
            texts = [first] + list(pool.map(block, range(int(count.group(1)))))

        # Keep the worst path of each group and the worst slack of each endpoint
        worst = {}
        failing = {}
        for text in texts:
            for path in re.finditer(r"^Startpoint:.*?\nPath Group: (\S+)\n.*?(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)\n",
                                    text, re.M | re.S):
                slack = float(path.group(2))
                if path.group(1) not in worst or slack < worst[path.group(1)][0]:
                    worst[path.group(1)] = (slack, path.group(0))
            for pin, slack in re.findall(r"^failing (\S+) (\S+)$", text, re.M):
                failing[pin] = min(failing.get(pin, 0.0), float(slack))
        if not worst:
            fail("the top level has no timed path")
        checks = first[:first.find("Startpoint:")] if "Startpoint:" in first else first
        checks = re.sub(r"^(input blocks|block done).*\n", "", checks, flags=re.M)
        lowest = min(slack for slack, _ in worst.values())
        total = sum(failing.values())
        report.write_text(checks + "\n".join(text for _, text in sorted(worst.values())) +
                          f"\nworst slack max {lowest:.1f}\ntns max {total:.1f}\n"
                          f"violating endpoints {len(failing)}\n")
        print(f"sta-hier: top level, slack {lowest:.1f} ps, {len(failing)} violating", flush=True)
        return f"{lowest:.1f}", f"{total:.1f}", str(len(failing))

    def check(self, module, status, seconds, record):
        """Stop on a failed run and return its slack, total and violators."""
        name, _, report, model = self.files(module)
        text, errors, slack, tns, violators = parse_report(report)
        if status != 0 or errors:
            print("\n".join(text.splitlines()[-10:]))
            fail(f"{module} failed")
        where = "top level" if module == self.top else f"level {self.height[module]} {module}"
        if record:
            if "slews written" not in text:
                fail(f"{module} wrote no slews")
            print(f"sta-hier: {where}, input slews of its models, {seconds:.0f} s", flush=True)
            return None
        if module != self.top and ("model written" not in text or not model.exists()):
            fail(f"{module} wrote no model")
        if not (slack and tns and violators):
            fail(f"cannot read the slack of {module} from {report}")
        print(f"sta-hier: {where}, slack {slack.group(1)} ps, {violators.group(1)} violating, "
              f"{seconds:.0f} s", flush=True)
        return slack.group(1), tns.group(1), violators.group(1)

    def batch(self, modules, record):
        with ThreadPoolExecutor(max_workers=self.jobs) as pool:
            results = list(pool.map(lambda module: self.run(module, record), modules))
        return [self.check(module, status, seconds, record)
                for module, (status, seconds) in zip(modules, results)]

    def collect(self, parents):
        """Take the worst input slews of every child from the runs of its parents."""
        paths = [self.dir / f"{self.files(parent)[0]}.slews" for parent in parents]
        self.slews.update(read_slews([path for path in paths if path.exists()]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("top")
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("STA_JOBS", "2")))
    args = parser.parse_args()

    tree = Hierarchy(args.top, Path(args.netlist), Path(args.out).resolve(), args.jobs)
    print(f"sta-hier: {args.top}, {len(tree.below)} modules below the top in {tree.levels} levels",
          flush=True)
    by_level = [[name for name in tree.below if tree.height[name] == level] for level in range(tree.levels)]

    # Build first models from the leaves up with a nominal input slew
    print("sta-hier: first models with a nominal input slew", flush=True)
    for modules in by_level:
        tree.batch(modules, record=False)

    # Find the slew at every model input from the top down
    # A slew at a model input depends only on the cell that drives it and on
    # the input capacitance, never on the arcs of the model, so one pass down
    # finds every slew that the final models need.
    print("sta-hier: input slews from the top down", flush=True)
    tree.batch([args.top], record=True)
    tree.collect([args.top])
    for modules in reversed(by_level[1:]):
        tree.batch(modules, record=True)
        tree.collect(modules)

    # Build the final models from the leaves up and time the top
    print("sta-hier: final models with the input slews found", flush=True)
    rows = []
    for modules in by_level:
        rows += zip(modules, tree.batch(modules, record=False))
    top_slack, top_tns, top_violators = tree.run_top()

    # Combine the reports into one for the summary
    # The levels below the top report their worst internal path under the name
    # of their module, and the combined worst slack is the lowest of all. A
    # total or a count below the top is taken once per distinct module.
    text = tree.files(args.top)[2].read_text()
    parts = [re.sub(r"^(worst slack max|tns max|violating endpoints) .*\n", "", text, flags=re.M)]
    worst = [float(top_slack)]
    total = float(top_tns)
    count = int(top_violators)
    for module, (slack, tns, violators) in rows:
        if slack.lower() == "inf":
            continue
        level_text = tree.files(module)[2].read_text()
        checks = re.search(r"^Startpoint:.*?slack \((?:MET|VIOLATED)\)\n", level_text, re.M | re.S)
        if not checks:
            fail(f"cannot read the worst path of {module}")
        parts.append(f"level {module}\n" + re.sub(r"^Path Group: \S+$", f"Path Group: {module}",
                                                   checks.group(0), flags=re.M))
        worst.append(float(slack))
        total += float(tns)
        count += int(violators)
    parts.append(f"worst slack max {min(worst):.1f}\ntns max {total:.1f}\nviolating endpoints {count}\n")
    (tree.out / "sta.txt").write_text("\n".join(parts))

    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024
    print(f"sta-hier: worst slack {min(worst):.1f} ps, peak sta memory {peak:.0f} MB", flush=True)


if __name__ == "__main__":
    main()
