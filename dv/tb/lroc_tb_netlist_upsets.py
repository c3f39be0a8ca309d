#!/usr/bin/env python3
# =============================================================================
# lroc_tb_netlist_upsets.py : copy-flop and stamp upset tasks for a netlist run
# =============================================================================
"""Write the testbench tasks that upset flops of the synthesized netlist.

One task flips one copy flop of a voted register in the configuration unit,
the other moves the stamp counter of the region that the testbench upsets.
Both name the flops as synthesis left them. Usage:
    lroc_tb_netlist_upsets.py NETLIST OUTPUT.svh
"""
import re
import sys

CELL_RE = re.compile(
    r"^\s*(DFF\w+)\s+\\(u_\w+)\.copy_([abc])_reg(\[(\d+)\])?\S*\s+\(", re.MULTILINE
)
STAMP_RE = re.compile(r"^\s*(DFF\w+)\s+(\\u_rbuf\.stamp_reg(\[(\d+)\])?\S*)\s+\(", re.MULTILINE)
INSTANCE_RE = r"^\s*{module}\s+(\\\S+|\w+)\s+\("

# region of the testbench's STAMP_PATH, as scopes of the chip and the column
STAMP_COLUMN = "g_col[1].u_ccol"
STAMP_REGION = "g_rrow[40].g_rcol[2].u_region"

# state net of each flop cell in the kit's models, and whether it holds the
# complement of the stored bit
STATE_NETS = {
    "DFFHQNx1_ASAP7_75t_R": ("int_fwire_IQN", True),
    "DFFHQNx2_ASAP7_75t_R": ("int_fwire_IQN", True),
    "DFFHQNx3_ASAP7_75t_R": ("int_fwire_IQN", True),
    "DFFHQx4_ASAP7_75t_R": ("int_fwire_IQ", False),
}


def module_body(text, name):
    start = text.find(f"module {name}(")
    if start < 0:
        sys.exit(f"lroc_tb_netlist_upsets.py: no module {name} in the netlist")
    end = text.find("endmodule", start)
    return text[start:end]


def instance_name(body, module, scope):
    for match in re.finditer(INSTANCE_RE.format(module=module), body, re.MULTILINE):
        if match.group(1).lstrip("\\") == scope:
            return match.group(1)
    sys.exit(f"lroc_tb_netlist_upsets.py: no {module} instance {scope} in the netlist")


def copy_flops(text):
    flops = []
    for match in CELL_RE.finditer(module_body(text, "lroc_cfg")):
        instance = match.group(0).strip().split(None, 1)[1].rsplit("(", 1)[0].strip()
        # a one-bit register has no index
        unit, copy = match.group(2), "abc".index(match.group(3))
        index = int(match.group(5) or 0)
        flops.append((unit, copy, index, instance))
    if not flops:
        sys.exit("lroc_tb_netlist_upsets.py: no copy flops found in lroc_cfg")

    # every voted bit keeps its three copies
    copies = {}
    for unit, copy, index, instance in flops:
        copies.setdefault((unit, index), []).append(copy)
    for (unit, index), found in sorted(copies.items()):
        if sorted(found) != [0, 1, 2]:
            names = "".join("abc"[copy] for copy in sorted(found))
            sys.exit(f"lroc_tb_netlist_upsets.py: bit {index} of {unit} has copies {names}, "
                     "not a, b and c")
    flops.sort()
    return flops


def stamp_flops(text):
    flops = {}
    for match in STAMP_RE.finditer(module_body(text, "lroc_region")):
        cell, instance, index = match.group(1), match.group(2), int(match.group(4) or 0)
        if cell not in STATE_NETS:
            sys.exit(f"lroc_tb_netlist_upsets.py: stamp flop {instance} is a {cell}, "
                     "whose state net is not known")
        if index in flops:
            sys.exit(f"lroc_tb_netlist_upsets.py: two flops for stamp bit {index}")
        flops[index] = (cell, instance)
    if not flops or sorted(flops) != list(range(len(flops))):
        sys.exit("lroc_tb_netlist_upsets.py: stamp flops of lroc_region missing or not "
                 f"numbered from 0 (bits {sorted(flops)})")
    return [flops[index] for index in range(len(flops))]


def copy_task(flops):
    units = len({unit for unit, copy, index, instance in flops})
    lines = [
        f"// {len(flops)} copy flops of {units} lroc_tmr instances in lroc_cfg.",
        "",
        "// The flop's inner data net is forced across one rising clk_per edge, so",
        "// the flop alone takes the complement of its next value. The copies share",
        "// one data net outside the cell, which a force there would flip in all three.",
        f"logic netlist_flip_value[{len(flops)}];",
        "",
        "task automatic netlist_flip(string unit, int copy, int index);",
        '  case ($sformatf("%s.%0d.%0d", unit, copy, index))',
    ]
    for number, (unit, copy, index, instance) in enumerate(flops):
        net = f"dut.u_cfg.{instance} .int_fwire_d"
        lines += [
            f'    "{unit}.{copy}.{index}": begin',
            f"      netlist_flip_value[{number}] = ~{net};",
            f"      force {net} = netlist_flip_value[{number}];",
            "      #2.5;",
            f"      release {net};",
            "    end",
        ]
    lines += [
        "    default:",
        "      lroc_report::error($sformatf(\"no copy flop %0d of bit %0d of %s in the netlist\",",
        "                                   copy, index, unit));",
        "  endcase",
        "endtask",
    ]
    return lines


def stamp_task(flops, column, region):
    width = len(flops)
    scope = f"dut.{column} .{region} "
    nets = []
    for cell, instance in flops:
        net, inverted = STATE_NETS[cell]
        nets.append((f"{scope}.{instance} .{net}", inverted))
    bits = ", ".join(("~" if inverted else "") + net for net, inverted in reversed(nets))
    lines = [
        f"// {width} stamp flops of region {STAMP_COLUMN}.{STAMP_REGION}.",
        "",
        "// A force on a flop's state net leaves the value stored in the cell as it",
        "// was, so the moved stamp is held across the next clk_bx edge, where the",
        "// flops store the next stamp counted from it, and released after that edge.",
        f"logic [{width - 1}:0] netlist_stamp_value;",
        f"logic netlist_stamp_state[{width}];",
        "",
        "task automatic netlist_stamp_upset(int delta);",
        f"  if ({width} != `LROC_STAMP_W)",
        f'    lroc_report::error("the netlist has {width} stamp flops per region");',
        f"  netlist_stamp_value = {{{bits}}};",
        "  if ($isunknown(netlist_stamp_value))",
        '    lroc_report::error("stamp of the upset region unknown in the netlist");',
        "  netlist_stamp_value = netlist_stamp_value + delta;",
    ]
    for index, (net, inverted) in enumerate(nets):
        value = ("~" if inverted else "") + f"netlist_stamp_value[{index}]"
        lines.append(f"  netlist_stamp_state[{index}] = {value};")
    for index, (net, inverted) in enumerate(nets):
        lines.append(f"  force {net} = netlist_stamp_state[{index}];")
    lines += ["  @(posedge clk_bx);", "  #1.25;"]
    for net, inverted in nets:
        lines.append(f"  release {net};")
    lines.append("endtask")
    return lines


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    netlist, output = sys.argv[1], sys.argv[2]
    with open(netlist) as handle:
        text = handle.read()

    copies = copy_flops(text)
    stamps = stamp_flops(text)
    column = instance_name(module_body(text, "lroc_top"), "lroc_ccol", STAMP_COLUMN)
    region = instance_name(module_body(text, "lroc_ccol"), "lroc_region", STAMP_REGION)

    lines = ["// Generated by dv/tb/lroc_tb_netlist_upsets.py from the synthesized netlist.", ""]
    lines += copy_task(copies) + [""] + stamp_task(stamps, column, region) + [""]
    with open(output, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
