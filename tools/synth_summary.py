#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : timing, area and voted-register summary of gatesyn runs
# =============================================================================
import re
import sys
from pathlib import Path

RUNS = ("region", "ccol", "chip")
CLOCKS = ("clk_per", "clk_bx")
PATH_COUNT = 10
REGIONS_PER_COLUMN = 384
COLUMNS = 32

# Top-level instances of the chip netlist that form the matrix
MATRIX_UNITS = ("lroc_ccol",)


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path}: empty")
    return lines


def unparsed(path, number, line):
    raise ReportError(f"{path}:{number}: line not understood: {line.strip()}")


# -----------------------------------------------------------------------------
# Results and log
# -----------------------------------------------------------------------------
RESULT_KEYS = {
    "cells": int,
    "registers": int,
    "area": float,
    "worst slack": float,
    "total negative slack": float,
    "cpu": str,
    "peak memory": str,
}
RESULT_NOTE = re.compile(r"^slacks are by ideal clocks")


def parse_results(path):
    results = {}
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("#") or RESULT_NOTE.match(line):
            continue
        for key, kind in RESULT_KEYS.items():
            if line.startswith(key + " "):
                results[key] = kind(line[len(key) + 1:].strip())
                break
        else:
            unparsed(path, number, line)
    missing = [key for key in ("cells", "registers", "area") if key not in results]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return results


ESTIMATE = re.compile(
    r"\[FLOW-040\] .*the clock of (\d+) ps is "
    r"(met with (\d+) ps to spare|missed by (\d+) ps)")


def parse_estimate(path):
    for line in read_lines(path):
        match = ESTIMATE.search(line)
        if match:
            if match.group(3) is not None:
                return int(match.group(1)), float(match.group(3))
            return int(match.group(1)), -float(match.group(4))
    raise ReportError(f"{path}: no layout estimate (FLOW-040)")


# -----------------------------------------------------------------------------
# Cell usage by module
# -----------------------------------------------------------------------------
CELLS_HEADER = re.compile(r"^=== .+ ===$")
CELLS_COUNT = re.compile(r"^\s+\d+\s+(?:[\d.]+\s+)?(?:-\s+\S+(?: \S+)?|cells|\S+)$")
CELLS_AREA = re.compile(r"^\s+Chip area for (top )?module '\\?(\S+)': ([\d.]+)$")
CELLS_SEQ = re.compile(r"^\s+of which used for sequential elements")


def parse_cells(path):
    areas = {}
    top = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or CELLS_HEADER.match(line) or CELLS_COUNT.match(line):
            continue
        if CELLS_SEQ.match(line):
            continue
        match = CELLS_AREA.match(line)
        if not match:
            unparsed(path, number, line)
        if match.group(1):
            top = (match.group(2), float(match.group(3)))
        else:
            areas[match.group(2)] = float(match.group(3))
    return areas, top


# -----------------------------------------------------------------------------
# Paths
# -----------------------------------------------------------------------------
PATH_END = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
PATH_START = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
PATH_HEADER = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_INPUT = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+\s+input delay and latency$")
PATH_PORT = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [\^v]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ \(port\) \S+$")
PATH_ARC = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [\^v]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ -> \S+ \((\S+)\) \S+$")
PATH_ARRIVAL = re.compile(r"^\s+-?[\d.]+\s+arrival at \S+ \((port|\S+)\)$")
PATH_REQUIRED = re.compile(r"^\s+-?[\d.]+\s+required$")
PATH_SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((met|violated)\)$")


def parse_paths(path):
    paths = []
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        match = PATH_END.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "arcs": 0,
                       "from_port": False}
            paths.append(current)
            continue
        if current is None:
            unparsed(path, number, line)
        match = PATH_START.match(line)
        if match:
            current["start"] = match.group(1)
            current["launch"] = match.group(3)
            continue
        if PATH_ARC.match(line):
            current["arcs"] += 1
            continue
        if PATH_PORT.match(line):
            current["from_port"] = True
            continue
        match = PATH_SLACK.match(line)
        if match:
            current["closed"] = True
            continue
        if (PATH_HEADER.match(line) or PATH_INPUT.match(line) or PATH_ARRIVAL.match(line)
                or PATH_REQUIRED.match(line)):
            continue
        unparsed(path, number, line)
    for entry in paths:
        if "start" not in entry or "closed" not in entry:
            raise ReportError(f"{path}: path to {entry['end']} is incomplete")
        # The launching flop's clock-to-output arc is no logic level.
        entry["levels"] = entry["arcs"] - (0 if entry["from_port"] else 1)
    return paths


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
MODULE = re.compile(r"^module (\S+?)\(")
INSTANCE = re.compile(r"^\s+(\S+)\s+(\\\S+|\S+)\s+\($")
FLOP_CELL = re.compile(r"^(ASYNC_)?DFF|^SDF")


def read_modules(path):
    """Instances of each module of a netlist, as (cell, instance name) pairs."""
    modules = {}
    current = None
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    with path.open() as netlist:
        for line in netlist:
            if line.startswith("module "):
                match = MODULE.match(line)
                if not match:
                    raise ReportError(f"{path}: module line not understood: {line.strip()}")
                if match.group(1) in modules:
                    raise ReportError(f"{path}: module {match.group(1)} defined twice")
                current = modules.setdefault(match.group(1), [])
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is not None and line.endswith("(\n"):
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    current.append((match.group(1), match.group(2).lstrip("\\")))
    return modules


# -----------------------------------------------------------------------------
# Voted registers
# -----------------------------------------------------------------------------
TMR_INSTANCE = re.compile(r"\blroc_tmr\s*#\s*\(.*?\)\s*(u_\w+)\s*\(", re.S)
# One-bit registers carry no index.
TMR_SOURCE = re.compile(r"^u_cfg/(u_\w+)\.copy_([abc])_reg(?:\[(\d+)\])?$")
TMR_FLOP = re.compile(r"^(u_\w+)\.copy_([abc])_reg(?:\[(\d+)\])?\$")


def check_voted(cfg_source, record_path, modules):
    instances = TMR_INSTANCE.findall(Path(cfg_source).read_text())
    if not instances:
        raise ReportError(f"{cfg_source}: no lroc_tmr instance found")

    text_bits = {}
    for number, line in enumerate(read_lines(record_path), 1):
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            unparsed(record_path, number, line)
        match = TMR_SOURCE.match(fields[0])
        if match:
            key = (match.group(1), int(match.group(3) or 0))
            text_bits.setdefault(key, set()).add(match.group(2))

    flops = {}
    cfg_modules = [name for name in modules if name.split("$")[0] == "lroc_cfg"]
    if len(cfg_modules) != 1:
        raise ReportError(f"netlist holds {len(cfg_modules)} lroc_cfg modules, expected one")
    for cell, name in modules[cfg_modules[0]]:
        match = TMR_FLOP.match(name)
        if match and FLOP_CELL.match(cell):
            key = (match.group(1), int(match.group(3) or 0))
            flops.setdefault(key, []).append(match.group(2))

    faults = []
    for instance in instances:
        if not any(key[0] == instance for key in text_bits):
            faults.append(f"{instance}: no register bits in the synthesized design")
    for key, copies in sorted(text_bits.items()):
        if copies != {"a", "b", "c"}:
            faults.append(f"{key[0]} bit {key[1]}: text copies {''.join(sorted(copies))}")
        found = sorted(flops.get(key, []))
        if found != ["a", "b", "c"]:
            faults.append(f"{key[0]} bit {key[1]}: flops {''.join(found) or 'none'}")
    for key in sorted(set(flops) - set(text_bits)):
        faults.append(f"{key[0]} bit {key[1]}: flop without a register bit of the text")

    flop_count = sum(len(copies) for copies in flops.values())
    return len(instances), len(text_bits), flop_count, faults


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def unit_of(point, run, instance_units):
    head = point.split("/")[0] if "/" in point else None
    if head is None:
        return "port"
    if run == "region":
        return "lroc_region"
    if run == "ccol":
        return "lroc_region" if ".u_region" in head else "lroc_ccol"
    return instance_units.get(head, "lroc_top")


def main(build_dir, cfg_source, summary_path):
    build = Path(build_dir)
    summary = Path(summary_path)
    if summary.exists():
        summary.unlink()

    results = {run: parse_results(build / f"{run}.results.txt") for run in RUNS}
    estimates = {run: parse_estimate(build / f"{run}.log") for run in RUNS}
    paths = {(run, clock): parse_paths(build / f"{run}.paths.{clock}.txt")
             for run in RUNS for clock in CLOCKS}
    for (run, clock), entries in paths.items():
        if not entries:
            raise ReportError(f"{run}.paths.{clock}.txt: no timed path")

    modules = read_modules(build / "chip.v")
    if "lroc_top" not in modules:
        raise ReportError(f"{build / 'chip.v'}: no lroc_top module")
    instance_units = {name: cell.split("$")[0] for cell, name in modules["lroc_top"]}

    chip_areas, chip_top = parse_cells(build / "chip.cells.txt")
    if chip_top is None or chip_top[0] != "lroc_top":
        raise ReportError(f"{build / 'chip.cells.txt'}: no total for lroc_top")

    voted = check_voted(cfg_source, build / "chip.registers.tsv", modules)

    assembled = read_modules(build / "lroc_top.v")
    undefined = sorted({cell for cells in assembled.values() for cell, _ in cells
                        if cell.startswith("lroc_") and cell not in assembled})
    if undefined:
        raise ReportError(f"lroc_top.v: modules not defined: {', '.join(undefined)}")

    out = []
    failed = False

    # timing
    out.append("Timing (slow corner, ps)")
    out.append("")
    out.append(f"{'Clock':<9}{'Worst slack':>12}  {'Run':<7}{'Status':<7}")
    worst_by_clock = {}
    for clock in CLOCKS:
        merged = [dict(entry, run=run) for run in RUNS for entry in paths[(run, clock)]]
        merged.sort(key=lambda entry: entry["slack"])
        worst_by_clock[clock] = merged
        worst = merged[0]
        status = "met" if worst["slack"] >= 0 else "FAILED"
        failed |= worst["slack"] < 0
        out.append(f"{clock:<9}{worst['slack']:>12.1f}  {worst['run']:<7}{status:<7}")
    out.append("")

    for clock in CLOCKS:
        out.append(f"Worst paths captured by {clock}")
        out.append(f"  {'Slack':>9} {'Levels':>6}  {'Run':<7}{'Unit':<22}Start -> End")
        for entry in worst_by_clock[clock][:PATH_COUNT]:
            start_unit = unit_of(entry["start"], entry["run"], instance_units)
            end_unit = unit_of(entry["end"], entry["run"], instance_units)
            unit = start_unit if start_unit == end_unit else f"{start_unit}>{end_unit}"
            out.append(f"  {entry['slack']:>9.1f} {entry['levels']:>6}  {entry['run']:<7}"
                       f"{unit:<22}{entry['start']} -> {entry['end']}")
        out.append("")

    out.append("Worst slack by run")
    out.append(f"  {'Run':<7}" + "".join(f"{clock:>10}" for clock in CLOCKS))
    for run in RUNS:
        slacks = "".join(f"{min(entry['slack'] for entry in paths[(run, clock)]):>10.1f}"
                         for clock in CLOCKS)
        out.append(f"  {run:<7}{slacks}")
    out.append("")

    out.append("Synthesis estimate of the layout (FLOW-040, shortest clock)")
    for run in RUNS:
        period, spare = estimates[run]
        out.append(f"  {run:<7}{spare:>9.1f} ps at {period} ps")
    out.append("")

    # area
    region_area = results["region"]["area"]
    chip_region_count = COLUMNS * REGIONS_PER_COLUMN
    rows = [("lroc_region", 1, region_area)]
    base_areas = [area for name, area in chip_areas.items() if name.split("$")[0] == "lroc_ccol"]
    if not base_areas:
        raise ReportError("chip run has no lroc_ccol module")
    column_base = max(base_areas)
    rows.append(("lroc_ccol base", 1, column_base))
    rows.append(("lroc_ccol with regions", 1, column_base + REGIONS_PER_COLUMN * region_area))

    unit_totals = {}
    unit_counts = {}
    for cell, name in modules["lroc_top"]:
        unit = cell.split("$")[0]
        if unit in MATRIX_UNITS or not unit.startswith("lroc_"):
            continue
        if cell not in chip_areas:
            raise ReportError(f"chip.cells.txt: no area for module {cell}")
        unit_totals[unit] = unit_totals.get(unit, 0.0) + chip_areas[cell]
        unit_counts[unit] = unit_counts.get(unit, 0) + 1
    for unit in sorted(unit_totals):
        rows.append((unit, unit_counts[unit], unit_totals[unit] / unit_counts[unit]))
    if "lroc_top" not in chip_areas:
        raise ReportError("chip.cells.txt: no area for the cells of lroc_top itself")
    rows.append(("lroc_top cells", 1, chip_areas["lroc_top"]))

    chip_total = chip_top[1] + chip_region_count * region_area
    column_count = sum(1 for cell, _ in modules["lroc_top"] if cell.split("$")[0] == "lroc_ccol")
    if column_count != COLUMNS:
        raise ReportError(f"chip netlist has {column_count} core columns, expected {COLUMNS}")

    out.append("Cell area (um2)")
    out.append("")
    out.append(f"{'Unit':<24}{'Instances':>9}{'Each':>14}{'Total':>14}")
    for unit, count, each in rows:
        instances = count
        if unit == "lroc_region":
            instances = chip_region_count
        elif unit.startswith("lroc_ccol"):
            instances = COLUMNS
        out.append(f"{unit:<24}{instances:>9}{each:>14.1f}{instances * each:>14.1f}")
    out.append(f"{'chip':<24}{1:>9}{chip_total:>14.1f}{chip_total:>14.1f}")
    out.append("")

    out.append("Runs")
    out.append(f"  {'Run':<7}{'Cells':>10}{'Registers':>11}{'Area':>12}")
    for run in RUNS:
        result = results[run]
        out.append(f"  {run:<7}{result['cells']:>10}{result['registers']:>11}{result['area']:>12.1f}")
    out.append("  The chip run holds the regions as black boxes, so its figures leave them out.")
    out.append("")

    out.append(f"Netlist lroc_top.v: {len(assembled)} modules, each defined once, none missing")
    out.append("")

    # voted registers
    instances, bits, flop_count, faults = voted
    status = "pass" if not faults else "FAILED"
    failed |= bool(faults)
    out.append("Voted registers")
    out.append(f"  {instances} lroc_tmr instances, {bits} voted bits, {flop_count} copy flops "
               f"(three per bit expected: {3 * bits}): {status}")
    out.extend(f"  {fault}" for fault in faults)

    text = "\n".join(line.rstrip() for line in out) + "\n"
    summary.write_text(text)
    sys.stdout.write(text)
    return 1 if failed else 0


# Exit status 1 is a failed check, 2 a missing report or a line not understood,
# in which case no summary is left behind.
if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: synth_summary.py BUILD_DIR LROC_CFG_V SUMMARY")
    try:
        sys.exit(main(*sys.argv[1:]))
    except ReportError as error:
        sys.stderr.write(f"synth summary: {error}\n")
        sys.exit(2)
