#!/usr/bin/env python3
# =============================================================================
# eqcheck_columns.py : core column boxes put back into the routed periphery
# =============================================================================
# usage: eqcheck_columns.py READ_NETLIST ROUTED_NETLIST OUT_NETLIST
#
# The layout cut the periphery at the pins of its empty core columns: each net
# at a column pin that reached a periphery cell became a block port named after
# the column and pin, and the open pixel-facing ports were removed. This script
# undoes that cut on the routed netlist. The ports are restored from the netlist
# that the layout read, the column ports become wires, and each column is
# instanced again with the connections of that netlist, so the result can be
# compared with the RTL top whose core columns are black boxes.
import re
import sys

COLUMN_CELL = "lroc_ccol"
PREFIX = "column_net_"


class CutError(Exception):
    pass


def module_text(text, name):
    match = re.search(r"^module\s+" + re.escape(name) + r"\s*\(.*?^endmodule", text, re.S | re.M)
    if not match:
        raise CutError(f"no module {name}")
    return match.group(0)


def declarations(module):
    """Port declarations as name -> (direction, msb, lsb, line)."""
    ports = {}
    for match in re.finditer(
        r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([\\\w][^\s;,]*)\s*;",
        module,
        re.M,
    ):
        direction, msb, lsb, name = match.groups()
        if msb is None:
            ports[name] = (direction, None, None, match.group(0).strip())
        else:
            ports[name] = (direction, int(msb), int(lsb), match.group(0).strip())
    return ports


def port_bits(ports):
    bits = set()
    for name, (_, msb, lsb, _) in ports.items():
        if msb is None:
            bits.add(name)
        else:
            for index in range(min(msb, lsb), max(msb, lsb) + 1):
                bits.add(f"{name}[{index}]")
    return bits


def expand(element, ports):
    """The bits of one element of a connection, MSB first."""
    element = element.strip()
    constant = re.fullmatch(r"(\d+)'([bh])([0-9a-fA-FxXzZ_]+)", element)
    if constant:
        width, base, digits = int(constant.group(1)), constant.group(2), constant.group(3)
        digits = digits.replace("_", "")
        if re.search(r"[xXzZ]", digits):
            raise CutError(f"unknown constant {element} at a column pin")
        value = int(digits, 2 if base == "b" else 16)
        return [f"1'b{(value >> index) & 1}" for index in range(width - 1, -1, -1)]
    if element in ports and ports[element][1] is not None:
        _, msb, lsb, _ = ports[element]
        step = -1 if msb >= lsb else 1
        return [f"{element}[{index}]" for index in range(msb, lsb + step, step)]
    return [element]


def main(read_path, routed_path, out_path):
    read_text = open(read_path).read()
    routed_text = open(routed_path).read()

    # top module of each netlist
    top_match = re.search(r"^module\s+([\\\w]\S*)\s*\(", routed_text, re.M)
    if not top_match:
        raise CutError("no module in the routed netlist")
    top = top_match.group(1)
    read_top = module_text(read_text, top)
    routed_top = module_text(routed_text, top)
    read_ports = declarations(read_top)
    routed_ports = declarations(routed_top)
    read_bits = port_bits(read_ports)

    # Column pins, in the order of the layout's port script
    instances = re.findall(COLUMN_CELL + r"\s+(\S+)\s+\(([^;]*)\);", read_top)
    if not instances:
        raise CutError("no core column instance in the netlist that the layout read")
    net_port = {}
    used_ports = set()
    columns = []
    for instance, connections in instances:
        column = re.search(r"g_col\[(\d+)\]", instance)
        if not column:
            raise CutError(f"unexpected core column instance {instance}")
        pins = []
        for pin, value in re.findall(r"\.(\w+)\(([^()]*)\)", connections):
            elements = [part for part in value.strip(" {}\n").split(",") if part.strip()]
            bits = [bit for element in elements for bit in expand(element, read_ports)]
            if len(bits) != len(elements):
                raise CutError(f"{instance}.{pin}: a connection element of several bits")
            width = len(bits)
            for position, bit in enumerate(bits):
                index = width - 1 - position
                if bit.startswith("1'b") or bit in read_bits or bit in net_port:
                    continue
                name = f"col{column.group(1)}_{pin}"
                port_bit = f"{name}[{index}]" if width > 1 else name
                if name in routed_ports and port_bit in port_bits({name: routed_ports[name]}):
                    net_port[bit] = port_bit
                    used_ports.add(name)
            pins.append((pin, bits))
        columns.append((instance, pins))

    # ports of the routed netlist
    for name, (direction, _, _, _) in routed_ports.items():
        if name in read_ports:
            if read_ports[name][0] != direction:
                raise CutError(f"port {name} changed direction in the layout")
        elif name not in used_ports:
            raise CutError(f"routed port {name} matches no core column pin")
    # A bus port takes the range of its highest and lowest bits, so bits that
    # the layout never made appear in its declaration but nowhere in the body.
    routed_port_bits = port_bits({name: routed_ports[name] for name in used_ports})
    missing = routed_port_bits - set(net_port.values())
    missing = {bit for bit in missing if re.search(re.escape(bit), routed_top)}
    if missing:
        raise CutError(f"column port bits with no pin: {sorted(missing)[:5]}")

    # nets that join column pins alone
    inner = {}

    def connect(bit):
        if bit.startswith("1'b") or bit in read_bits:
            return bit
        if bit in net_port:
            return net_port[bit]
        if bit not in inner:
            inner[bit] = f"{PREFIX}{len(inner)}"
        return inner[bit]

    boxes = []
    for instance, pins in columns:
        lines = []
        for pin, bits in pins:
            value = ", ".join(connect(bit) for bit in bits)
            lines.append(f"    .{pin}({{{value}}})" if len(bits) > 1 else f"    .{pin}({value})")
        boxes.append(f"  {COLUMN_CELL} {instance} (\n" + ",\n".join(lines) + "\n  );\n")
    if re.search(r"\b" + PREFIX + r"\d", routed_top):
        raise CutError(f"the routed netlist already uses names {PREFIX}N")

    # ports of the read netlist, column ports as wires
    header = re.search(r"^module\s+\S+\s*\(.*?\);", routed_top, re.S | re.M).group(0)
    body = routed_top[len(header):]
    port_list = ", ".join(name for name in read_ports)
    body_lines = []
    for line in body.split("\n"):
        match = re.match(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[\d+:\d+\]\s*)?([\\\w]\S*)\s*;", line)
        if match and match.group(2) in used_ports:
            line = line.replace(match.group(1), "wire", 1)
        body_lines.append(line)
    body = "\n".join(body_lines)
    added = [read_ports[name][3] for name in read_ports if name not in routed_ports]
    added += [f"wire {name};" for name in inner.values()]
    body = body.replace("\n", "\n " + "\n ".join(added) + "\n", 1)
    body = body[: body.rindex("endmodule")] + "".join(boxes) + "endmodule\n"

    with open(out_path, "w") as out:
        out.write(f"module {top} ({port_list});{body}")
    print(
        f"{len(columns)} columns, {len(routed_port_bits)} column port bits, "
        f"{len(read_ports) - len([n for n in read_ports if n in routed_ports])} ports restored, "
        f"{len(inner)} nets between column pins alone"
    )


if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: eqcheck_columns.py READ_NETLIST ROUTED_NETLIST OUT_NETLIST")
    try:
        main(*sys.argv[1:])
    except CutError as error:
        sys.exit(f"eqcheck_columns: {error}")
