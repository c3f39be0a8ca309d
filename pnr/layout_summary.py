# =============================================================================
# layout_summary.py : one line per block and layout check
# =============================================================================
import pathlib
import sys

CORNERS = ("WC", "BC")


def block_lines(block_dir, block):
    """Yield (check, value, passed) for one block."""
    checks_file = next(block_dir.glob("reports/asap7/*/base/checks.txt"), None)
    if checks_file is None:
        yield "checks", "no checks.txt (flow did not finish)", False
        return
    found = {}
    for line in checks_file.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "nets" and len(words) == 3:
            found["nets"] = (int(words[1]), int(words[2]))
        elif words[0] == "ports" and len(words) == 3:
            found["ports"] = (int(words[1]), int(words[2]))
        elif words[0] == "drc" and len(words) == 2:
            found["drc"] = int(words[1])
        elif words[0] in ("setup", "hold") and len(words) == 3:
            found[f"{words[0]} {words[1]}"] = float(words[2])
        else:
            yield "checks", f"unparsed line: {line}", False

    if "nets" in found:
        routed, total = found["nets"]
        yield "routed nets", f"{routed} of {total}", routed == total and total > 0
    else:
        yield "routed nets", "missing", False
    if "ports" in found:
        timed, total = found["ports"]
        yield "port delays", f"{timed} of {total} min and max", timed == total and total > 0
    else:
        yield "port delays", "missing", False
    if "drc" in found:
        yield "router DRC", str(found["drc"]), found["drc"] == 0
    else:
        yield "router DRC", "missing report", False
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            key = f"{kind} {corner}"
            if key in found:
                yield f"WNS {key}", f"{found[key]:.1f} ps", found[key] >= 0
            else:
                yield f"WNS {key}", "missing", False


def main():
    pnr_dir = pathlib.Path(sys.argv[1])
    status = 0
    for block in sys.argv[2:]:
        block_dir = pnr_dir / block
        seconds = block_dir / "seconds"
        time_text = f"{seconds.read_text().strip()} s" if seconds.exists() else "-"
        for check, value, passed in block_lines(block_dir, block):
            print(f"{block:<10} {check:<14} {value:<28} {'pass' if passed else 'FAIL'}"
                  f"   ({time_text})")
            status |= not passed
    return status


if __name__ == "__main__":
    sys.exit(main())
