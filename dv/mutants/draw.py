#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and pick their faults
# =============================================================================
"""Draw mutant lines and write them to the mutant table.

usage: draw.py [--add] [--per-class N] [--build DIR] [--changed-since REV] [FILE...]
Without files every unit is drawn. Without --add the table must not exist,
and with --add the new rows are appended to it. With --changed-since only the
lines that differ from revision REV are drawn.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
OPERATORS = "dv/mutants/operators.txt"
SOURCE = "dv/mutants/random_source.bin"
COLUMNS = ["id", "unit", "line", "class", "operator", "old", "new", "test", "status"]

# words of a target name that make its line control logic
CONTROL_WORDS = set("""
    state valid ready en enable busy full empty done lock locked unlock ptr level
    count counter cnt timer timeout req request grant ack stall hold phase sel
    start stop flag flags err error rst reset pending active mode first last free
    held push pop take expire match drop due ok bad run fire execute abort clear
    flush sweep jump reload load tick strobe idle we wait slot step is tagged stored
    try lost keep set write read decode started end op""".split())
CONDITION = re.compile(r"==|!=|(?<!<)<(?![<=])|(?<![<>=])<=|(?<![->])>(?!>)|>=|&&|\|\|")

KEYWORDS = set("if else begin end case casez casex endcase default assign always "
               "posedge negedge or for".split())
SKIPPED = re.compile(r"(wire|reg|input|output|inout|integer|genvar|localparam|parameter|"
                     r"module|endmodule|function|endfunction|generate|endgenerate|for|"
                     r"always|endcase|end|begin|`)\b|\.|\)")
ASSIGN = re.compile(r"(assign\s+)?([A-Za-z_]\w*)((\s*\[[^\]]*\])*)\s*(<=|=)(?!=)\s*")
LABEL = re.compile(r"([\w`',{}\s]+?)\s*:(?![:=])")
CONSTANT = re.compile(r"(`\w+|[A-Z][A-Z0-9_]*|\d*'[bBoOdDhH][0-9a-fA-F_]+|\d+"
                      r"|\{[^{}]*\{[^{}]*\}\})$")


def squeeze(text):
    return " ".join(text.split())


# -----------------------------------------------------------------------------
# Line parser
# -----------------------------------------------------------------------------
def blank_comments(lines):
    """Return the lines with comments, strings and attributes blanked."""
    out, in_block = [], False
    for line in lines:
        chars, i = list(line), 0
        while i < len(chars):
            pair = line[i:i + 2]
            if in_block:
                if pair == "*/":
                    chars[i:i + 2], in_block, i = "  ", False, i + 2
                    continue
                chars[i] = " "
            elif pair == "/*":
                chars[i:i + 2], in_block, i = "  ", True, i + 2
                continue
            elif pair == "//":
                chars[i:] = " " * (len(chars) - i)
                break
            elif pair == "(*":
                end = line.find("*)", i)
                end = len(chars) if end < 0 else end + 2
                chars[i:end] = " " * (end - i)
                i = end
                continue
            i += 1
        out.append("".join(chars).rstrip())
    return out


def close_paren(code, open_at, depth=0):
    """Index of the parenthesis that closes the one at open_at, or -1."""
    for i in range(open_at, len(code)):
        depth += {"(": 1, ")": -1}.get(code[i], 0)
        if depth == 0:
            return i
    return -1


def is_control(lhs):
    words = set(lhs.lower().split("_")) - {"reg", "next"}
    return bool(words & CONTROL_WORDS)


def parse(lines):
    """Yield (line index, class, spans, conditions, rhs, lhs, open braces) for
    logic lines."""
    blanked = blank_comments(lines)
    declared = r"^\s*(?:input|output|inout)?\s*(?:wire|reg)\s+([A-Za-z_]\w*)\s*[,;=]?\s*$"
    single = {m.group(1) for m in (re.match(declared, code) for code in blanked) if m}
    pending, case_depth = None, 0
    for index, code in enumerate(blanked):
        stripped = code.strip()
        if not stripped:
            continue
        start = len(code) - len(code.lstrip())
        spans, conds, rhs, lhs, control = [], [], None, None, False

        if pending:
            control, lhs = pending["control"], pending["lhs"]
            if not re.search(r"[\w`]", code):
                pending = None if stripped.endswith(";") else pending
                continue
            if pending["kind"] == "cond":
                end = close_paren(code, start, pending["depth"])
                spans.append((start, len(code) if end < 0 else end))
                pending = dict(pending, depth=pending["depth"] + code.count("(") - code.count(")"))
                if end >= 0:
                    pending = None
            else:
                spans.append((start, len(code)))
                rhs = (start, len(code))
                braces = pending["braces"]
                pending = dict(pending, braces=braces + code.count("{") - code.count("}"))
                if stripped.endswith(";"):
                    pending = None
                yield index, control, spans, conds, rhs, lhs, braces
                continue
            yield index, control, spans, conds, rhs, lhs, 0
            continue

        if re.match(r"(end\s+)?case[zx]?\s*\(", stripped):
            case_depth += 1
            open_at = code.index("(")
            end = close_paren(code, open_at)
            yield index, True, [(open_at + 1, end)], [], None, None, 0
            continue
        if re.match(r"endcase\b", stripped):
            case_depth = max(case_depth - 1, 0)
            continue

        i = start + re.match(r"(end\b\s*)?(else\b\s*)?", stripped).end()
        rest = code[i:]
        if re.match(r"if\s*\(", rest):
            open_at = i + rest.index("(")
            end = close_paren(code, open_at)
            control = True
            if end < 0:
                spans.append((open_at + 1, len(code)))
                depth = code.count("(", open_at) - code.count(")", open_at)
                pending = {"kind": "cond", "control": True, "lhs": None, "depth": depth}
                yield index, True, spans, [], None, None, 0
                continue
            spans.append((open_at + 1, end))
            conds.append((open_at + 1, end))
            i = end + 1
        elif case_depth and not re.match(r"(end|else)\b", stripped):
            label = LABEL.match(code, start)
            if label:
                if label.group(1).strip() != "default":
                    spans.append(label.span(1))
                    control = True
                i = label.end()

        rest = code[i:].lstrip()
        i = len(code) - len(rest)
        if rest and not SKIPPED.match(rest):
            assign = ASSIGN.match(code, i)
            if assign:
                lhs = assign.group(2)
                control = (control or is_control(lhs) or lhs in single
                           or bool(CONDITION.search(code, assign.end())))
                rhs = (assign.end(), len(code))
                spans.append(rhs)
                if not stripped.endswith(";"):
                    braces = code.count("{", rhs[0]) - code.count("}", rhs[0])
                    pending = {"kind": "stmt", "control": control, "lhs": lhs, "braces": braces}
        if any(re.search(r"[\w`]", code[a:b]) for a, b in spans):
            yield index, control, spans, conds, rhs, lhs, 0


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def editable_map(code, spans, macros=True):
    """True for each character an operator may change."""
    editable = [False] * len(code)
    for a, b in spans:
        for i in range(a, b):
            editable[i] = True
    depth = 0
    for i, char in enumerate(code):
        if char == "]":
            depth -= 1
        if depth > 0:
            editable[i] = False
        if char == "[":
            depth += 1
    for match in re.finditer(r"`\w+", code) if macros else ():
        for i in range(*match.span()):
            editable[i] = False
    for match in re.finditer(r"\{\s*(\([^{}]*\)|[\w`]+)\s*\{", code):
        for i in range(*match.span(1)):
            editable[i] = False
    return editable


def binary(code, at):
    before = code[:at].rstrip()
    return bool(before) and bool(re.match(r"[\w)\]}]", before[-1]))


SIMPLE = {
    "eq-ne": (r"(?<![=!<>])==(?!=)", "!=", False),
    "ne-eq": (r"!=(?!=)", "==", False),
    "lt-le": (r"(?<![<])<(?![<=])", "<=", True),
    "le-lt": (r"(?<![<])<=(?!=)", "<", True),
    "gt-ge": (r"(?<![>=])>(?![>=])", ">=", True),
    "ge-gt": (r"(?<![>])>=", ">", True),
    "add-sub": (r"\+(?![+:])", "-", True),
    "sub-add": (r"-(?![-:>])", "+", True),
    "land-lor": (r"&&", "||", False),
    "lor-land": (r"\|\|", "&&", False),
    "and-or": (r"(?<![&~])&(?!&)", "|", True),
    "or-and": (r"(?<![|~])\|(?!\|)", "&", True),
    "xor-xnor": (r"(?<!~)\^(?!~)", "~^", True),
    "not-drop": (r"(?<!\^)~(?!\^)|!(?!=)", "", False),
}


def flip_number(match):
    if match.group(4):
        return str(int(match.group(4)) ^ 1)
    size, base, digits = match.group(1) or "", match.group(2), match.group(3).replace("_", "")
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(digits, radix) ^ 1
    text = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:x}"}[radix].format(value)
    return "%s'%s%s" % (size, base, text.zfill(len(digits)))


def signal_at(code, editable, start):
    """Span of the first signal with its selects from start, or of the whole
    concatenation that holds it."""
    for match in re.finditer(r"(?<![\w$`'])[A-Za-z_]\w*", code[start:]):
        a, b = start + match.start(), start + match.end()
        name = match.group()
        if (not editable[a] or name in KEYWORDS or re.fullmatch(r"[A-Z][A-Z0-9_]*", name)
                or re.match(r"\s*\(", code[b:])):
            continue
        depth = code[:a].count("{") - code[:a].count("}")
        if depth > 0:
            a = [i for i in range(a) if code[i] == "{" and
                 code[:i].count("{") == code[:i].count("}")][-1]
            depth, b = 0, a
            while b < len(code):
                depth += {"{": 1, "}": -1}.get(code[b], 0)
                b += 1
                if depth == 0:
                    return a, b
            return None
        select = re.match(r"(\s*\[[^\[\]]*(\[[^\[\]]*\][^\[\]]*)*\])*", code[b:])
        return a, b + select.end()
    return None


def mutate(code, name, spans, conds, rhs, lhs, braces):
    """Return (start, end, replacement) of the operator on the line, or None."""
    editable = editable_map(code, spans)
    if name in SIMPLE:
        pattern, becomes, needs_operand = SIMPLE[name]
        for match in re.finditer(pattern, code):
            a, b = match.span()
            if all(editable[a:b]) and (not needs_operand or binary(code, a)):
                return a, b, becomes
    elif name == "not-add" and conds:
        a, b = conds[0]
        return a, b, "!(%s)" % code[a:b].strip()
    elif name == "const-flip":
        number = (r"(?<![\w$`'.])(\d+)?'([bBoOdDhH])([0-9a-fA-F_]+)"
                  r"|(?<![\w$`'.])(\d+)(?![\w'.])")
        for match in re.finditer(number, code):
            if all(editable[match.start():match.end()]):
                return match.start(), match.end(), flip_number(match)
    elif name == "index-shift":
        for match in re.finditer(r"(?<=[\w\]])\[\s*([A-Za-z_]\w*|\d+)\s*\]", code):
            if editable[match.start()]:
                index = match.group(1)
                if index.isdigit():
                    shifted = str(int(index) - 1 if int(index) > 0 else 1)
                else:
                    shifted = index + " + 1'b1"
                return match.start(), match.end(), "[%s]" % shifted
    elif name == "reset-flip" and rhs and lhs and lhs.endswith("_reg"):
        text = code[rhs[0]:rhs[1]].strip().rstrip(";").strip()
        if CONSTANT.match(text):
            a = code.index(text, rhs[0])
            return a, a + len(text), "~(%s)" % text
    elif name == "stuck-one":
        replicate = r"\{\s*(?:\([^{}]*\)|[\w`]+)\s*\{\s*([A-Za-z_]\w*(?:\[[^\]]*\])?)\s*\}\s*\}"
        for match in re.finditer(replicate, code):
            a, b = match.span(1)
            if editable[a] and not re.fullmatch(r"[A-Z][A-Z0-9_]*", code[a:b].split("[")[0]):
                return a, b, "1'b1"
    elif name == "named-flip":
        named = editable_map(code, [rhs] if rhs else [], macros=False)
        for match in re.finditer(r"(?<![\w$'])(`\w+|[A-Z][A-Z0-9_]*)(?![\w(])", code):
            if all(named[match.start():match.end()]):
                return match.start(), match.end(), "~(%s)" % match.group()
    elif name == "stuck-zero" and spans and not braces:
        found = signal_at(code, editable, rhs[0] if rhs else spans[0][0])
        if found:
            return found[0], found[1], "0"
    return None


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def apply_line(lines, index, new):
    indent = re.match(r"\s*", lines[index]).group()
    return lines[:index] + [indent + new] + lines[index + 1:]


def write(root, unit, lines):
    with open(os.path.join(root, unit), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def lint(root, unit, lines, log):
    write(root, unit, lines)
    module = re.search(r"^\s*module\s+(\w+)", "\n".join(lines), re.M).group(1)
    command = ["verilator", "--lint-only", "--quiet", "-Irtl", "-y", "rtl", "-y", "rtl/lib",
               "-y", "dv/models", "--top-module", module, "rtl/lint_waivers.vlt", unit]
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    log.write("$ %s\n%s%s" % (" ".join(command), result.stdout, result.stderr))
    log.flush()
    return result.returncode == 0


def changed_lines(revision, unit):
    """Line numbers of unit that differ from its text at revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", unit],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--per-class", type=int, default=15)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--add", action="store_true")
    parser.add_argument("--changed-since", metavar="REV")
    parser.add_argument("units", nargs="*", metavar="FILE")
    args = parser.parse_args()
    os.chdir(ROOT)

    operators = [line.split()[0] for line in open(OPERATORS) if line.strip()
                 and not line.startswith("#")]
    unknown = [name for name in operators if name not in SIMPLE and name not in
               ("not-add", "const-flip", "index-shift", "reset-flip", "named-flip",
                "stuck-one", "stuck-zero")]
    if unknown:
        sys.exit("draw: unknown operators in %s: %s" % (OPERATORS, " ".join(unknown)))

    rows = []
    if os.path.exists(TABLE):
        if not args.add:
            sys.exit("draw: %s exists, and later draws only add rows (use --add)" % TABLE)
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle][1:]
    if args.units:
        units = args.units
    else:
        units = sorted(f for f in os.listdir("rtl") if re.fullmatch(r"lroc_\w+\.v", f))
        units = ["rtl/" + f for f in units if f != "lroc_top.v"]
        units += sorted("rtl/lib/" + f for f in os.listdir("rtl/lib") if f.endswith(".v"))
    taken = {(row[1], "".join(row[5].split())) for row in rows}
    changed = {unit: changed_lines(args.changed_since, unit) for unit in units} \
        if args.changed_since else None

    sources, candidates = {}, {True: [], False: []}
    for unit in units:
        sources[unit] = open(unit).read().split("\n")
        if sources[unit][-1] == "":
            sources[unit].pop()
        for index, control, *parsed in parse(sources[unit]):
            key = "".join(sources[unit][index].split())
            if changed is not None and index + 1 not in changed[unit]:
                continue
            if (unit, key) not in taken:
                candidates[control].append((unit, index, parsed))
    print("draw: %d control and %d data lines in %d units" %
          (len(candidates[True]), len(candidates[False]), len(units)))

    work = os.path.abspath(os.path.join(args.build, "draw"))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    shutil.copytree("dv/models", os.path.join(work, "dv", "models"))
    log = open(os.path.join(work, "lint.log"), "w")
    clean = set()
    number = max([int(row[0][1:]) for row in rows] + [0])

    for control in (True, False):
        listing = os.path.join(work, "control.txt" if control else "data.txt")
        with open(listing, "w") as handle:
            for unit, index, *_ in candidates[control]:
                handle.write("%s:%d\n" % (unit, index + 1))
        order = subprocess.run(["shuf", "--random-source=" + SOURCE, listing],
                               capture_output=True, text=True, check=True).stdout.split()
        lookup = {"%s:%d" % (c[0], c[1] + 1): c for c in candidates[control]}
        accepted = 0
        for drawn in order:
            if accepted == args.per_class:
                break
            unit, index, parsed = lookup[drawn]
            lines, code = sources[unit], blank_comments(sources[unit])[index]
            code = code + " " * (len(lines[index]) - len(code))
            for name in operators:
                change = mutate(code, name, *parsed)
                if change:
                    break
            else:
                print("draw: %s:%d has no operator, passed over" % (unit, index + 1))
                continue
            a, b, becomes = change
            old, new = squeeze(lines[index]), squeeze(lines[index][:a] + becomes + lines[index][b:])
            if new == old:
                print("draw: %s:%d %s leaves the line unchanged, passed over" % (unit, index + 1, name))
                continue
            if unit not in clean:
                if not lint(work, unit, lines, log):
                    sys.exit("draw: %s does not lint unmutated, see %s" % (unit, log.name))
                clean.add(unit)
            builds = lint(work, unit, apply_line(lines, index, new), log)
            write(work, unit, lines)
            number += 1
            status = "drawn" if builds else "left: does not build"
            rows.append(["m%02d" % number, unit, str(index + 1), "control" if control else "data",
                         name, old, new, "none yet", status])
            accepted += builds
            print("draw: m%02d %s:%d %s %s%s" % (number, unit, index + 1,
                  "control" if control else "data", name, "" if builds else ", does not build"))
        if accepted < args.per_class:
            sys.exit("draw: only %d %s lines could be drawn" %
                     (accepted, "control" if control else "data"))

    with open(TABLE, "w") as handle:
        for row in [COLUMNS] + rows:
            handle.write("\t".join(row) + "\n")
    print("draw: %d rows in %s" % (len(rows), TABLE))


if __name__ == "__main__":
    main()
