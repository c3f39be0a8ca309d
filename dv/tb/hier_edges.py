#!/usr/bin/env python3
# =============================================================================
# hier_edges.py : evaluate a hierarchical block at its clock edge
# =============================================================================
# Usage: hier_edges.py WRAPPER.sv [INPUT...]
#
# Verilator's wrapper evaluates the block at every trigger of the logic that
# drives its inputs. The rewrite hands the inputs over at the rising clock
# edge, and between edges only when one of the named inputs changes, those
# with a path to an output through no flop. It holds only for a block whose
# sole trigger is that edge, which is checked.
import re
import sys
from pathlib import Path


def fail(message):
    sys.exit(f"hier_edges.py: {sys.argv[1]}: {message}")


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: hier_edges.py WRAPPER.sv [INPUT...]")
    wrapper = Path(sys.argv[1])
    comb_inputs = sys.argv[2:]
    text = wrapper.read_text()

    # wrapper parts
    comb = re.search(r"\n( *)always_comb begin\n( *)(last_combo_seqnum__V = "
                     r"(\w+)_protectlib_combo_update\(.*?\);)\n *end\n", text, re.S)
    if not comb:
        fail("no always_comb block with the combo update")
    indent, call, lib = comb.group(1), comb.group(3), comb.group(4)
    clock = re.search(r"\n *always @\((\w+)\) begin\n( *)" + lib +
                      r"_protectlib_combo_ignore\(.*?\);\n", text, re.S)
    if not clock:
        fail("no clock process with the combo ignore call")
    clk = clock.group(1)
    ports = re.search(r"\bmodule\s+\w+\s*\((.*?)\);", text, re.S)
    inputs = re.findall(r"\binput\s+logic\s*(?:\[[^]]*\])?\s*(\w+)", ports.group(1))
    for name in comb_inputs:
        if name not in inputs or name == clk:
            fail(f"'{name}' is not a data input of the block")
    if comb.start() > clock.start():
        fail("the clock process comes before the always_comb block")

    # every trigger of the block's own logic must be the rising clock edge
    triggers = set()
    for source in wrapper.parent.glob("*__Slow.cpp"):
        triggers.update(re.findall(r"region trigger index \d+ is active: (@\(.*?\))\\n",
                                   source.read_text()))
    edges = {t for t in triggers if not re.fullmatch(r"@\( \w+\)", t)}
    if not edges:
        fail("no triggers found in the block's code")
    other = sorted(t for t in edges if not re.fullmatch(r"@\(posedge [\w.\[\]]*\b" + clk + r"\)", t))
    if other:
        fail(f"triggers other than the rising edge of {clk}: {', '.join(other[:4])}")

    # hand-over of the inputs lowers the library's clock
    library = wrapper.with_suffix(".cpp")
    code = library.read_text()
    update = re.search(r"long long " + lib + r"_protectlib_combo_update\(.*?\n( *)handlep__V->eval\(\);",
                       code, re.S)
    if not update:
        fail(f"no combo update in {library.name}")
    code = (code[:update.end() - len("handlep__V->eval();")] + f"handlep__V->{clk} = 0;\n" +
            update.group(1) + code[update.end() - len("handlep__V->eval();"):])

    # between edges, only for the named inputs
    if comb_inputs:
        between = (f"\n{indent}always @({' or '.join(comb_inputs)}) begin\n"
                   f"{comb.group(2)}{call}\n{indent}end\n")
    else:
        between = "\n"
    body = clock.group(2)
    edge = (f"\n{indent}always @(posedge {clk}) begin\n"
            f"{body}{call}\n")
    text = (text[:comb.start()] + between + text[comb.end():clock.start()] + edge +
            text[clock.end():])

    # outputs from time 0, as the always_comb gave them
    created = re.search(r"\n( *)handle__V = " + lib + r"_protectlib_create\(.*?\);\n", text)
    if not created:
        fail("no create call in the initial block")
    text = text[:created.end()] + f"{created.group(1)}{call}\n" + text[created.end():]

    library.write_text(code)
    wrapper.write_text("// verilator lint_off MULTIDRIVEN\n" + text)


if __name__ == "__main__":
    main()
