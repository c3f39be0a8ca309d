#!/usr/bin/env python3
# =============================================================================
# coverage.py : RTL coverage and cover points from the test runs
# =============================================================================
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
ROW_RE = re.compile(r'(\S+)\s+(\d+(?:-\d+)?)\s+"([^"]+)"\s+(\S.*)')
LABEL_RE = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")


def fail(message):
    sys.exit(f"coverage: FAIL ({message})")


def lines_of(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


# Each point is one line: C '<key>\x02<value>\x01...' count.
def read_points(path):
    for number, line in enumerate(open(path, errors="replace"), 1):
        if line.startswith("C '"):
            body, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = body.strip("\x01").split("\x01")
            yield dict(field.split("\x02", 1) for field in fields), int(count)
        elif not line.startswith("# SystemC::Coverage"):
            fail(f"{path}:{number}: line not understood")


def read_exclusions():
    rules = []
    for number, line in enumerate(open(EXCLUSIONS), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = ROW_RE.fullmatch(line.strip())
        if not match:
            fail(f"{EXCLUSIONS}:{number}: expected file, line range, quoted first line and reason")
        file, span, text = match.group(1, 2, 3)
        rtl = open(file).read().splitlines() if os.path.isfile(file) else []
        first = int(span.split("-")[0])
        found = " ".join(rtl[first - 1].split()) if first <= len(rtl) else "no such line"
        if found != " ".join(text.split()):
            fail(f"{EXCLUSIONS}:{number}: {file} line {first} is '{found}', not '{text}'")
        rules.append(dict(file=file, lines=lines_of(span), where=number, used=0))
    return rules


def checker_covers():
    covers = set()
    for path in sorted(glob.glob("dv/checkers/*.sv")):
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", open(path).read(), flags=re.S)
        if len(LABEL_RE.findall(text)) != len(re.findall(r"\bcover\s+property\b", text)):
            fail(f"{path}: a cover property has no label")
        covers.update((path, label) for label in LABEL_RE.findall(text))
    return covers


def main(out):
    # Every instrumented run must have left its data.
    if not os.path.isfile(f"{out}/coverage.list"):
        fail(f"no test run in {out}, run make test first")
    tests = open(f"{out}/coverage.list").read().split()
    result = {name: open(f"{out}/result/{name}").read().strip()
              if os.path.isfile(f"{out}/result/{name}") else "no result" for name in tests}
    missing = [name for name in tests if not os.path.isfile(f"{out}/coverage/{name}.dat")]
    # A listed known issue that fails stops before its data is written, so it is
    # named and left out rather than counted as a run that lost its data.
    listed = os.environ.get("TEST_LIST", "dv/tests.list")
    known_names = {cols[0] for cols in (line.split() for line in open(listed))
                   if len(cols) >= 8 and not cols[0].startswith("#") and cols[7] == "known"}
    known = [name for name in missing if name in known_names]
    for name in known:
        print(f"coverage: no data from {name}, a listed known issue: {result[name]}")
    missing = [name for name in missing if name not in known]
    for name in missing:
        print(f"coverage: no data from {name}: {result[name]}")
    if not tests:
        fail(f"no instrumented run in {out}")
    if missing:
        fail(f"{len(missing)} of {len(tests)} instrumented runs left no data")
    failed = [name for name in tests
              if not result[name].startswith("pass") and name not in known_names]
    for name in failed:
        print(f"coverage: {name} did not pass: {result[name]}")

    merged = f"{out}/coverage.dat"
    subprocess.run(["verilator_coverage", "--write", merged,
                    *[f"{out}/coverage/{name}.dat" for name in tests if name not in known]],
                   check=True)

    # lines and arms of rtl/, hit in any instance
    rules, covers = read_exclusions(), checker_covers()
    counts = collections.defaultdict(int)
    for point, count in read_points(merged):
        page, kind, file = point.get("page", "").split("/")[0], point.get("o"), point.get("f")
        if page == "v_user":
            counts["cover", file, kind] += count
            continue
        if page not in ("v_line", "v_branch") or (kind != "block" and kind not in ARMS):
            fail(f"coverage point of page {page} and type {kind} not understood")
        rule = next((rule for rule in rules if rule["file"] == file and
                     int(point["l"]) in rule["lines"]), None)
        if rule:
            rule["used"] += 1
        elif file.startswith("rtl/"):
            for number in lines_of(point.get("S", "")) or {int(point["l"])}:
                counts["line", file, number] = max(counts["line", file, number], count)
            if kind != "block":
                arm = ("arm", file, f"{point['l']} {kind} arm", point.get("n"))
                counts[arm] = max(counts[arm], count)

    # figures per file and in all
    status = 1 if failed else 0
    print(f"{'file':<28} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6}")
    for name in sorted({key[1] for key in counts if key[0] != "cover"}) + [None]:
        figures = []
        for what in ("line", "arm"):
            hits = [count for key, count in counts.items()
                    if key[0] == what and name in (None, key[1])]
            figures += [sum(map(bool, hits)), len(hits)]
        print(f"{name or 'total':<28} {figures[0]:>5}/{figures[1]:<5} {percent(*figures[:2]):>6} "
              f"{figures[2]:>5}/{figures[3]:<5} {percent(*figures[2:]):>6}")
    for key, count in sorted(counts.items(), key=str):
        if key[0] != "cover" and not count:
            print(f"  missed {key[1]}:{key[2]}{' line' if key[0] == 'line' else ''}")
    if not figures[1] or not figures[3]:
        fail("no RTL coverage points in the data")
    for what, hit, total in (("line", *figures[:2]), ("branch", *figures[2:])):
        if 100.0 * hit < TARGET * total:
            print(f"coverage: {what} coverage {percent(hit, total)}% is below {TARGET:.0f}%")
            status = 1
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: {EXCLUSIONS}:{rule['where']} matches no coverage point")
            status = 1

    # cover properties of the checkers
    found = {key[1:]: count for key, count in counts.items() if key[0] == "cover"}
    for path, label in sorted(covers | set(found)):
        problem = ("is not a cover property of the checkers" if (path, label) not in covers else
                   "is missing from the data" if (path, label) not in found else
                   "was not hit" if not found[path, label] else None)
        if problem:
            print(f"coverage: cover point {label} of {path} {problem}")
            status = 1
        else:
            print(f"  cover {path} {label:<28} {found[path, label]:>10}")
    selection = open(f"{out}/filter").read().strip()
    print(f"coverage: {'FAIL' if status else 'PASS'} (lines {percent(*figures[:2])}%, "
          f"branches {percent(*figures[2:])}%, "
          f"{sum(1 for key in covers if found.get(key))} of {len(covers)} cover points hit, "
          f"{len(tests)} runs{' of the tests matching ' + selection if selection else ''})")
    return status


if __name__ == "__main__":
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else "build/test"))
