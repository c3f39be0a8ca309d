#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the RTL in Verilator
# =============================================================================
"""Build the coverage models, run the selected tests and report rtl/ coverage.

usage: coverage.py [--build DIR] [--jobs N] [--filter REGEX]
"""
import argparse
import collections
import os
import re
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TESTS = "dv/tests.list"
EXCLUSIONS = "dv/coverage/exclusions.txt"
TARGET = 90.0
FAIL_RE = re.compile(r"TEST FAILED|%Error|%Fatal")
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-O2", "--quiet",
             "--x-assign", "unique", "--x-initial", "unique", "--coverage-line",
             "--coverage-user", "rtl/lint_waivers.vlt"]


# The model is compiled without C++ optimization, which builds it in a quarter
# of the time and runs it at about half the speed.
MAKE_OPTS = ["OPT_FAST=-O0"]
TOP_LIST = "dv/tb/tb_matrix.f"

# Five of the six seeds of the random readout test are left out. They take
# about 5 minutes each here and added no line or branch in a run with all
# of them.
LEFT_OUT = re.compile(r"^top2_readout_random_(2[2-6]|early_.*|off6_.*)$")


# -----------------------------------------------------------------------------
# Test selection
# -----------------------------------------------------------------------------
# The unit tests run as listed. The two-column top-level tests of the simulator
# run on one flat Verilator model with the checkers of tb_matrix.f. The
# region-buffer checker is left out there, since it slows 768 regions down
# tenfold, and runs in the region and core-column tests instead.
def select(pattern):
    tests = []
    for line in open(TESTS):
        cols = line.split()
        if not cols or cols[0].startswith("#"):
            continue
        name, sim, top, flist, args, plus, seed = cols[:7]
        status = cols[7] if len(cols) > 7 else "-"
        limit = int(cols[8]) if len(cols) > 8 else 900
        if sim == "verilator" and flist.startswith("dv/unit/"):
            model = (top, flist, () if args == "-" else tuple(args.split(",")))
        elif sim == "sim" and flist == "dv/tb/tb_col2.f":
            model = (top, TOP_LIST, tuple(args.split(",")) + ("-DLROC_TB_FLAT",))
        else:
            continue
        if LEFT_OUT.match(name) or (pattern and not re.search(pattern, name)):
            continue
        plusargs = [] if plus == "-" else plus.split(",")
        tests.append(dict(name=name, model=model, plusargs=plusargs, seed=seed,
                          known=status == "known", limit=limit))
    return tests


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------
class Cores:
    """Counts the cores in use, so builds and runs together stay within the limit.

    A waiting build goes before every waiting run, or the runs of the first
    models would hold off the compile of the others to the end."""

    def __init__(self, total):
        self.total, self.used, self.builds, self.cond = total, 0, 0, threading.Condition()

    def take(self, count, build=False):
        with self.cond:
            self.builds += build
            self.cond.wait_for(lambda: self.used + count <= self.total and
                               (build or not self.builds))
            self.builds -= build
            self.used += count

    def give(self, count):
        with self.cond:
            self.used -= count
            self.cond.notify_all()


def build(model, folder, cores, jobs):
    top, flist, args = model
    steps = [(1, VERILATOR + ["--output-groups", str(jobs), "--top-module", top, "--Mdir", folder,
                              "-f", flist, *args]),
             (jobs, ["make", "-C", folder, "-f", f"V{top}.mk", "-s", "-j", str(jobs), *MAKE_OPTS])]
    with open(os.path.join(folder, "build.log"), "w") as log:
        for count, command in steps:
            cores.take(count, build=True)
            try:
                if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode:
                    return False
            finally:
                cores.give(count)
    return True


def run(test, binary, out, cores):
    log_name = os.path.join(out, "log", test["name"] + ".log")
    data = os.path.join(out, "data", test["name"] + ".dat")
    command = [binary, f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}", f"+seed={test['seed']}", *test["plusargs"]]
    cores.take(1)
    start = time.time()
    try:
        with open(log_name, "w") as log:
            rc = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                timeout=test["limit"]).returncode
        text = open(log_name, errors="replace").read()
        failed = FAIL_RE.search(text)
        if failed:
            verdict = "fail: " + text[failed.start():].splitlines()[0]
        elif rc != 0:
            verdict = f"fail: exit status {rc}"
        elif "\nTEST PASSED\n" not in "\n" + text:
            verdict = "fail: no TEST PASSED line"
        elif not os.path.exists(data):
            verdict = "fail: no coverage file"
        else:
            verdict = "pass"
    except subprocess.TimeoutExpired:
        verdict = f"fail: timed out after {test['limit']} s"
    finally:
        cores.give(1)
    return verdict, time.time() - start


# -----------------------------------------------------------------------------
# Coverage database
# -----------------------------------------------------------------------------
# Each point of a .dat file is one line: C '<key>\x02<value>\x01...' count,
# with its lines in key S. Every point other than a plain block is an arm of
# an if, else if, case or ?:, and counts as a branch. Verilator files the arms
# of else if and case under its line points.
def read_points(path):
    points = []
    for line in open(path, errors="replace"):
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rstrip().rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.strip("\x01").split("\x01"))
        fields["count"] = int(count)
        points.append(fields)
    return points


def lines_of(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions():
    rules = []
    for number, line in enumerate(open(EXCLUSIONS), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cols = line.split(None, 2)
        where = f"{EXCLUSIONS}:{number}"
        if len(cols) < 3 or not re.fullmatch(r"\d+(-\d+)?", cols[1]):
            sys.exit(f"coverage: {where}: expected file, line range and reason")
        if not os.path.isfile(cols[0]):
            sys.exit(f"coverage: {where}: no file {cols[0]}")
        rules.append(dict(file=cols[0], lines=lines_of(cols[1]), where=where, used=0))
    return rules


def excluded(point, rules):
    for rule in rules:
        if point["f"] == rule["file"] and int(point["l"]) in rule["lines"]:
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(merged, out):
    rules = read_exclusions()
    files = collections.defaultdict(lambda: dict(lines={}, branches={}))
    seen = set()
    user = []
    for point in read_points(merged):
        page = point.get("page", "")
        if page.startswith("v_user"):
            user.append(point)
            continue
        seen.add(point.get("f"))
        if not point.get("f", "").startswith("rtl/") or excluded(point, rules):
            continue
        entry = files[point["f"]]
        span = lines_of(point.get("S", "")) or {int(point["l"])}
        for number in span:
            entry["lines"][number] = max(entry["lines"].get(number, 0), point["count"])
        if point.get("o") != "block":
            arm = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            entry["branches"][arm] = max(entry["branches"].get(arm, 0), point["count"])

    status = 0
    for rule in rules:
        if not rule["used"] and rule["file"] in seen:
            print(f"coverage: {rule['where']}: exclusion matches no coverage point")
            status = 1

    # per-file table and the missed lines and branches
    totals = [0, 0, 0, 0]
    table = [f"{'file':<28} {'lines':>11} {'line %':>7} {'branches':>11} {'branch %':>9}"]
    missed = []
    for name in sorted(files):
        entry = files[name]
        line_hit = sum(1 for count in entry["lines"].values() if count)
        branch_hit = sum(1 for count in entry["branches"].values() if count)
        figures = [line_hit, len(entry["lines"]), branch_hit, len(entry["branches"])]
        totals = [a + b for a, b in zip(totals, figures)]
        table.append(f"{name:<28} {line_hit:>5}/{len(entry['lines']):<5} "
                     f"{percent(*figures[:2]):>7.1f} {branch_hit:>5}/{len(entry['branches']):<5} "
                     f"{percent(*figures[2:]):>9.1f}")
        lines = sorted(number for number, count in entry["lines"].items() if not count)
        branches = [f"{line} {kind}" for (line, _, kind), count in sorted(entry["branches"].items())
                    if not count]
        if lines or branches:
            missed.append(f"{name}\n  lines:    {' '.join(map(str, lines)) or '-'}\n"
                          f"  branches: {', '.join(branches) or '-'}")
    line_pct, branch_pct = percent(*totals[:2]), percent(*totals[2:])
    table.append(f"{'total':<28} {totals[0]:>5}/{totals[1]:<5} {line_pct:>7.1f} "
                 f"{totals[2]:>5}/{totals[3]:<5} {branch_pct:>9.1f}")

    # cover points of the checkers, summed over the testbenches
    hits = collections.defaultdict(int)
    benches = collections.defaultdict(set)
    for point in user:
        name = re.sub(r"__.*", "", point["page"].split("/", 1)[1]) + "." + point.get("o", "")
        hits[name] += point["count"]
        if point["count"]:
            benches[name].add(point.get("h", "").split(".", 1)[0])
    covers = [f"{name:<44} {hits[name]:>9} {' '.join(sorted(benches[name])) or '-'}"
              for name in sorted(hits)]
    text = "\n".join(table + ["", "Cover points (name, hits, testbenches):"] +
                     (covers or ["none"]) + ["", "Missed lines and branches:"] + missed) + "\n"
    open(os.path.join(out, "report.txt"), "w").write(text)
    print("\n".join(table))
    print("\n".join([f"{'cover point':<44} {'hits':>9} testbenches"] + covers))
    print(f"cover points: {sum(1 for name in hits if hits[name])} of {len(hits)} hit")
    print(f"FIGURE coverage_line={line_pct:.1f} coverage_branch={branch_pct:.1f} "
          f"lines={totals[1]} branches={totals[3]} exclusions={len(rules)}")
    if totals[1] == 0 or totals[3] == 0:
        print("coverage: no RTL coverage points found")
        return 1
    for name in sorted(hits):
        if not hits[name]:
            print(f"coverage: cover point {name} was not hit")
            status = 1
    for what, value in (("line", line_pct), ("branch", branch_pct)):
        if value < TARGET:
            print(f"coverage: {what} coverage {value:.1f}% is below the {TARGET:.0f}% target")
            status = 1
    return status


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--filter", default=os.environ.get("TEST_FILTER", ""))
    opts = parser.parse_args()
    os.chdir(ROOT)
    out, start = opts.build, time.time()
    for folder in ("log", "data"):
        os.makedirs(os.path.join(out, folder), exist_ok=True)
        for old in os.listdir(os.path.join(out, folder)):
            os.remove(os.path.join(out, folder, old))

    tests = select(opts.filter)
    if not tests:
        sys.exit("coverage: no tests selected")
    models = list(dict.fromkeys(test["model"] for test in tests))
    folders = {model: os.path.join(out, "sim", f"{model[0]}_{index}")
               for index, model in enumerate(models)}
    cores = Cores(opts.jobs)

    # The longest build, the two-column top, starts first. Each test starts
    # once its model is built.
    def build_and_run(model, pool):
        os.makedirs(folders[model], exist_ok=True)
        began = time.time()
        ok = build(model, folders[model], cores, opts.jobs)
        print(f"build {model[0]} {' '.join(model[2])}: {'ok' if ok else 'failed'} "
              f"({time.time() - began:.0f} s)", flush=True)
        binary = os.path.join(folders[model], f"V{model[0]}")
        return [(test, pool.submit(run, test, binary, out, cores) if ok else None)
                for test in tests if test["model"] == model]

    with ThreadPoolExecutor(opts.jobs) as pool, ThreadPoolExecutor(len(models)) as builders:
        order = sorted(models, key=lambda model: model[1] != TOP_LIST)
        jobs = [builders.submit(build_and_run, model, pool) for model in order]
        results = [(test, future.result() if future else ("fail: build failed", 0.0))
                   for job in jobs for test, future in job.result()]

    failed = 0
    for test, (verdict, seconds) in results:
        if verdict != "pass" and test["known"]:
            verdict = "known issue, " + verdict
        elif verdict != "pass":
            failed += 1
        print(f"{test['name']:<36} {verdict} ({seconds:.0f} s)")
    print(f"coverage: {len(models)} models, {len(tests)} tests, {failed} failed, "
          f"{time.time() - start:.0f} s")

    data = sorted(os.path.join(out, "data", name) for name in os.listdir(os.path.join(out, "data")))
    if not data:
        sys.exit("coverage: no coverage files written")
    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged, *data], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotate"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
    status = report(merged, out)
    print(f"coverage: report in {out}/report.txt, annotated sources in {out}/annotate")
    return 1 if failed else status


if __name__ == "__main__":
    sys.exit(main())
