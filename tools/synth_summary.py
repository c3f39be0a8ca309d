#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : timing, area and voted registers of gatesyn runs
# =============================================================================
import re
import sys
from pathlib import Path

RUNS, CLOCKS = ("region", "ccol", "chip"), ("clk_per", "clk_bx")
COLUMNS, REGIONS = 32, 32 * 384
NUM = r"-?\d+(?:\.\d+)?"
ARC = rf"\s+{NUM}\s+{NUM} [\^v]\s+\d+\s+{NUM}\s+{NUM}\s+\S+"
COPY = r"(u_\w+)\.copy_([abc])_reg(?:\[(\d+)\])?"

# Every line of a report must match one pattern of its list whole.
RESULTS = (("value", rf"(cells|registers) (\d+)|(area|worst slack|total negative slack) ({NUM})"),
           ("skip", r"#.*|slacks are by ideal clocks.*|(?:cpu|peak memory) .*"))
CELLS = (("area", rf"\s+Chip area for (top )?module '\\?(\S+)': ({NUM})"),
         ("skip", r"\s*|=== .+ ===|\s+of which used for sequential elements.*"
                  r"|\s+\d+\s+(?:[\d.]+\s+)?(?:-\s+\S+(?: \S+)?|cells|\S+)"))
PATHS = (("end", rf"Endpoint (\S+), slack ({NUM})"),
         ("start", r"Startpoint (\S+), (?:rising|falling) edge of \S+"),
         ("arc", rf"{ARC} -> \S+ \(\S+\) \S+"), ("port", rf"{ARC} \(port\) \S+"),
         ("closed", rf"\s+{NUM}\s+slack \((?:met|violated)\)"),
         ("skip", rf"\s*|\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net"
                  rf"|\s+{NUM}\s+{NUM}\s+input delay and latency"
                  rf"|\s+{NUM}\s+(?:arrival at \S+ \(\S+\)|required)"))
RECORD = (("bit", r"([^\t]*)(?:\t[^\t]*){5}"), ("skip", r"#.*"))
MACRO = "fakeram"
MACRO_ARC = re.compile(rf"\s+({NUM})\s+{NUM} [\^v]\s+\d+\s+{NUM}\s+{NUM}\s+\S+/clk -> \S+ "
                       rf"\({MACRO}\w*\) \S+")
ESTIMATE = re.compile(r"\[FLOW-040\] .*the clock of (\d+) ps is "
                      r"(?:met with (\d+) ps to spare|missed by (\d+) ps)")


def fail(message):
    sys.stderr.write(f"synth summary: {message}\n")
    sys.exit(2)


def lines_of(path):
    return (path.is_file() and path.read_text().splitlines()) or fail(f"{path}: missing or empty")


def scan(path, patterns):
    for number, line in enumerate(lines_of(path), 1):
        found = next(((kind, match) for kind, pattern in patterns
                      if (match := re.fullmatch(pattern, line))), None)
        if not found:
            fail(f"{path}:{number}: line not understood: {line.strip()}")
        if found[0] != "skip":
            yield found


def paths_of(path):
    paths = []
    for kind, match in scan(path, PATHS):
        if kind == "end":
            paths.append({"end": match[1], "slack": float(match[2]), "arc": 0, "port": 0})
        elif paths:
            paths[-1][kind] = match[1] if kind == "start" else paths[-1].get(kind, 0) + 1
        else:
            fail(f"{path}: {kind} line ahead of the first endpoint")
    for entry in paths:
        if "start" not in entry or "closed" not in entry:
            fail(f"{path}: path to {entry['end']} is incomplete")
        # the launching flop's clock-to-output arc is no logic level
        entry["levels"] = entry["arc"] - (0 if entry["port"] else 1)
    return paths or fail(f"{path}: no timed path")


def modules_of(path):
    modules, current = {}, None
    for line in lines_of(path):
        if line.startswith("module "):
            name = re.match(r"module (\S+?)\(", line) or fail(f"{path}: not understood: {line}")
            if name[1] in modules:
                fail(f"{path}: module {name[1]} defined twice")
            current = modules[name[1]] = []
        elif line.startswith("endmodule"):
            current = None
        elif current is not None and (match := re.fullmatch(r"\s+(\S+)\s+(\\\S+|\S+)\s+\(", line)) \
                and match[1] not in ("module", "input", "output", "wire"):
            current.append((match[1].split("$")[0], match[1], match[2].lstrip("\\")))
    return modules


def main(build, cfg_source, summary):
    build, summary = Path(build), Path(summary)
    summary.unlink(missing_ok=True)

    # reports
    results = {run: {match[1] or match[3]: float(match[2] or match[4]) for _, match
                     in scan(build / f"{run}.results.txt", RESULTS)} for run in RUNS}
    if any(not {"cells", "registers", "area"} <= values.keys() for values in results.values()):
        fail("a results report has no cells, registers or area")
    estimates = [next(filter(None, map(ESTIMATE.search, lines_of(build / f"{run}.log"))), None)
                 or fail(f"{run}.log: no layout estimate (FLOW-040)") for run in RUNS]
    paths = {(run, clock): paths_of(build / f"{run}.paths.{clock}.txt")
             for run in RUNS for clock in CLOCKS}
    areas, totals = {}, {}
    for _, match in scan(build / "chip.cells.txt", CELLS):
        (totals if match[1] else areas)[match[2]] = float(match[3])
    modules = modules_of(build / "chip.v")
    top = modules.get("lroc_top") or fail("chip.v: no lroc_top module")
    assembled = modules_of(build / "lroc_top.v")
    undefined = {cell for cells in assembled.values() for _, cell, _ in cells
                 if cell.startswith("lroc_") and cell not in assembled}
    if undefined:
        fail(f"lroc_top.v: modules not defined: {', '.join(sorted(undefined))}")

    # timing
    ranked = {clock: sorted((dict(entry, run=run) for run in RUNS for entry in paths[run, clock]),
                            key=lambda entry: entry["slack"]) for clock in CLOCKS}
    out = ["Timing (slow corner, ps)", "", f"{'Clock':<9}{'Worst slack':>12}  {'Run':<7}Status"]
    out += [f"{clock:<9}{ranked[clock][0]['slack']:>12.1f}  {ranked[clock][0]['run']:<7}"
            f"{'met' if ranked[clock][0]['slack'] >= 0 else 'FAILED'}" for clock in CLOCKS]
    for clock in CLOCKS:
        out += ["", f"Worst paths captured by {clock}",
                f"  {'Slack':>9} {'Levels':>6}  {'Run':<7}Start -> End"]
        out += [f"  {entry['slack']:>9.1f} {entry['levels']:>6}  {entry['run']:<7}"
                f"{entry['start']} -> {entry['end']}" for entry in ranked[clock][:10]]
    out += ["", "Worst slack by run", f"  {'Run':<7}{CLOCKS[0]:>10}{CLOCKS[1]:>10}"]
    out += [f"  {run:<7}" + "".join(f"{min(e['slack'] for e in paths[run, clock]):>10.1f}"
                                    for clock in CLOCKS) for run in RUNS]
    out += ["", "Synthesis estimate of the layout (FLOW-040, shortest clock)"]
    out += [f"  {run:<7}{float(match[2] or '-' + match[3]):>9.1f} ps at {match[1]} ps"
            for run, match in zip(RUNS, estimates)]

    # RAM macros, kept as cells and timed by the arcs of their Liberty file,
    # whose ns are read as ps: a clock-to-output arc under 1 ps or over the
    # period would be a unit left unconverted
    macros = {run: sum(cell.startswith(MACRO) for cells in modules_of(build / f"{run}.v").values()
                       for cell, _, _ in cells) for run in RUNS}
    macro_slack = {}
    for run in (run for run in RUNS if macros[run]):
        for way in ("out", "in"):
            report = build / f"{run}.paths.macro_{way}.txt"
            macro_slack[run, way] = min(entry["slack"] for entry in paths_of(report))
        arcs = {float(match[1]) for line in lines_of(build / f"{run}.paths.macro_out.txt")
                if (match := MACRO_ARC.fullmatch(line))}
        if not arcs or not all(1.0 <= arc < 2500.0 for arc in arcs):
            fail(f"{run}.paths.macro_out.txt: macro clock-to-output arcs {sorted(arcs)} not in ps")
        out += ["", f"RAM macros of the {run} run (ps)",
                f"  {macros[run]} instances, clock to read data {max(arcs):.1f} ps",
                f"  worst slack out of them {macro_slack[run, 'out']:>9.1f}",
                f"  worst slack into them   {macro_slack[run, 'in']:>9.1f}"]
    if not macros["chip"]:
        fail("chip.v: no RAM macro instance")

    # area
    region = results["region"]["area"]
    columns = [areas[cell] for unit, cell, _ in top if unit == "lroc_ccol" and cell in areas]
    if len(columns) != COLUMNS or "lroc_top" not in areas or "lroc_top" not in totals:
        fail(f"chip.cells.txt: no area of lroc_top, or not {COLUMNS} core columns in chip.v")
    rows = [("lroc_region", REGIONS, region), ("lroc_ccol base", COLUMNS, max(columns)),
            ("lroc_ccol with regions", COLUMNS, max(columns) + REGIONS // COLUMNS * region)]
    blocks = {}
    for unit, cell, _ in top:
        if unit.startswith("lroc_") and unit != "lroc_ccol":
            blocks.setdefault(unit, []).append(areas.get(cell))
    if None in sum(blocks.values(), []):
        fail("chip.cells.txt: a unit of lroc_top has no area")
    rows += [(unit, len(each), sum(each) / len(each)) for unit, each in sorted(blocks.items())]
    rows += [("lroc_top cells", 1, areas["lroc_top"]),
             ("chip", 1, totals["lroc_top"] + REGIONS * region)]
    out += ["", "Cell area (um2)", "", f"{'Unit':<24}{'Instances':>9}{'Each':>14}{'Total':>14}"]
    out += [f"{unit:<24}{count:>9}{each:>14.1f}{count * each:>14.1f}" for unit, count, each in rows]
    out += ["", "Runs", f"  {'Run':<7}{'Cells':>10}{'Registers':>11}{'Area':>12}"]
    out += [f"  {run:<7}{results[run]['cells']:>10.0f}{results[run]['registers']:>11.0f}"
            f"{results[run]['area']:>12.1f}" for run in RUNS]
    out += ["  The chip run holds the regions as black boxes, so its figures leave them out.", "",
            f"Netlist lroc_top.v: {len(assembled)} modules, each defined once, none missing", ""]

    # voted registers, three copy flops for every bit of the text
    instances = re.findall(r"\blroc_tmr\s*#\s*\(.*?\)\s*(u_\w+)\s*\(",
                           "\n".join(lines_of(Path(cfg_source))), re.S) or fail("no lroc_tmr")
    copies = {}
    for _, match in scan(build / "chip.registers.tsv", RECORD):
        if bit := re.fullmatch(rf"u_cfg/{COPY}", match[1]):
            copies.setdefault((bit[1], int(bit[3] or 0)), [set(), []])[0].add(bit[2])
    cfg = [name for name in modules if name.split("$")[0] == "lroc_cfg"]
    for _, cell, name in modules[cfg[0]] if len(cfg) == 1 else fail("chip.v: not one lroc_cfg"):
        if (bit := re.match(rf"{COPY}\$", name)) and re.match(r"(ASYNC_)?DFF|SDF", cell):
            copies.setdefault((bit[1], int(bit[3] or 0)), [set(), []])[1].append(bit[2])
    faults = [f"{name}: no register bits in the synthesized design" for name in instances
              if not any(key[0] == name and text for key, (text, _) in copies.items())]
    faults += [f"{name} bit {bit}: copies {''.join(sorted(text)) or 'none'} in the text, flops "
               f"{''.join(sorted(found)) or 'none'}" for (name, bit), (text, found)
               in sorted(copies.items()) if text != set("abc") or sorted(found) != list("abc")]
    bits = sum(bool(text) for text, _ in copies.values())
    flops = sum(len(found) for _, found in copies.values())
    out += ["Voted registers", f"  {len(instances)} lroc_tmr instances, {bits} voted bits, {flops} "
            f"copy flops (three per bit expected: {3 * bits}): {'FAILED' if faults else 'pass'}"]
    out += [f"  {fault}" for fault in faults]

    text = "\n".join(line.rstrip() for line in out) + "\n"
    summary.write_text(text)
    sys.stdout.write(text)
    return 1 if faults or any(ranked[clock][0]["slack"] < 0 for clock in CLOCKS) or \
        any(slack < 0 for slack in macro_slack.values()) else 0


# Exit status 1 is a failed check, and 2 a missing report or a line not
# understood, which leaves no summary behind.
if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]) if len(sys.argv) == 4 else fail("usage: BUILD CFG_SOURCE SUMMARY"))
