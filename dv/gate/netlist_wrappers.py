#!/usr/bin/env python3
# Wrappers that put unit netlists in place of their RTL

import argparse
import re
import sys

# Ports that the RTL declares as unpacked arrays, with their element counts. A netlist packs
# such a port with element 0 in the top bits.
UNPACKED = {
    ("rbt_trigger_unit", "req_o"): 9,
    ("rbt_trigger_unit", "oldest_start_o"): 8,
    ("rbt_event_builder", "status_i"): 8,
    ("rbt_event_builder", "frag_i"): 8,
    ("rbt_throttle", "frag_fill_i"): 8,
}

# Instance of each unit in the top level
INSTANCES = {
    "rbt_group": "gen_group[0].u_group",
    "rbt_reset_ctrl": "u_reset_ctrl",
    "rbt_time_base": "u_time_base",
    "rbt_trigger_unit": "u_trigger_unit",
    "rbt_event_builder": "u_event_builder",
    "rbt_readout": "u_readout",
    "rbt_throttle": "u_throttle",
    "rbt_regs": "u_regs",
}

# Stand-ins for the RTL that the testbench's upset scenarios reach into
STAND_INS = {
    "rbt_group": "rbt_gate_engine_stand_in u_match_engine ()",
    "rbt_trigger_unit": "rbt_gate_trigger_fifo_stand_in u_fifo ()",
}

# Parameters that the RTL instances pass, and the value the netlist was built for
PARAMETERS = {"rbt_group": ("GROUP", 0)}


def read_ports(text, unit):
    head = re.search(r"^module\s+" + re.escape(unit) + r"\s*\((.*?)\);", text, re.S | re.M)
    if not head:
        sys.exit(f"wrappers: module {unit} not found")
    ports = []
    for line in text[head.end():].splitlines():
        line = line.strip()
        if not line:
            continue
        match = re.match(r"(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\w+);$", line)
        if not match:
            break
        width = int(match.group(3)) - int(match.group(4)) + 1 if match.group(2) else 1
        ports.append((match.group(1), match.group(5), width))
    return ports, head.start()


def wrapper(unit, ports):
    lines = []
    parameter = PARAMETERS.get(unit)
    header = f"module {unit}"
    if parameter:
        header += f" #(\n    parameter {parameter[0]} = {parameter[1]}\n)"
    lines.append(header + " (")

    # Ports as the RTL parent sees them
    declarations = []
    for direction, name, width in ports:
        count = UNPACKED.get((unit, name))
        if count:
            if width % count:
                sys.exit(f"wrappers: {unit}.{name} of {width} bits is not {count} elements")
            declarations.append(f"    {direction} logic [{width // count - 1}:0] {name} [{count}]")
        else:
            declarations.append(f"    {direction} logic [{width - 1}:0] {name}")
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("")

    # Unpacked arrays to packed vectors and back. Outputs change 1 ps after the netlist's,
    # because its flip-flops switch in the step of the clock edge, where a reader at that edge
    # (the RTL around it or the checker) must still see the value from before the edge, as it
    # does from the RTL's nonblocking assignments.
    connections = []
    for direction, name, width in ports:
        count = UNPACKED.get((unit, name))
        if not count:
            if direction == "input":
                connections.append(f".{name}({name})")
            else:
                lines.append(f"  logic [{width - 1}:0] {name}_netlist;")
                lines.append(f"  assign #1ps {name} = {name}_netlist;")
                connections.append(f".{name}({name}_netlist)")
            continue
        element = width // count
        lines.append(f"  logic [{width - 1}:0] {name}_packed;")
        for index in range(count):
            part = f"{name}_packed[{(count - 1 - index) * element}+:{element}]"
            if direction == "input":
                lines.append(f"  assign {part} = {name}[{index}];")
            else:
                lines.append(f"  assign #1ps {name}[{index}] = {part};")
        connections.append(f".{name}({name}_packed)")
    lines.append("")
    lines.append(f"  {unit}_netlist u_netlist (")
    lines.append("      " + ",\n      ".join(connections))
    lines.append("  );")

    # The netlist holds one set of parameters
    if parameter:
        lines.append("")
        lines.append("  initial begin")
        lines.append(f"    if ({parameter[0]} != {parameter[1]}) begin")
        lines.append(f'      $fatal(1, "%m: the netlist is built for {parameter[0]} {parameter[1]}, not %0d", {parameter[0]});')
        lines.append("    end")
        lines.append("  end")
    if unit in STAND_INS:
        lines.append("")
        lines.append("  // The testbench's path into the RTL")
        lines.append(f"  {STAND_INS[unit]};")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="file for the renamed netlists and their wrappers")
    parser.add_argument("config", help="file for the configuration that puts them in place")
    parser.add_argument("units", nargs="+", help="UNIT=NETLIST pairs")
    args = parser.parse_args()

    with open(args.out, "w") as out:
        for pair in args.units:
            unit, netlist = pair.split("=", 1)
            with open(netlist) as source:
                text = source.read()
            ports, start = read_ports(text, unit)
            renamed = text[:start] + re.sub(r"^module\s+" + re.escape(unit) + r"\s*\(",
                                            f"module {unit}_netlist(", text[start:], count=1)
            if renamed.count(f"module {unit}_netlist(") != 1:
                sys.exit(f"wrappers: cannot rename {unit}")
            out.write(renamed)
            out.write("\n")
            out.write(f"// {unit} netlist in place of the RTL\n")
            out.write(wrapper(unit, ports))
            out.write("\n")
            print(f"wrappers: {unit} from {netlist}, {len(ports)} ports")

    # Every other instance keeps its RTL
    with open(args.config, "w") as out:
        out.write("// Unit netlists in place of their RTL, written by dv/gate/netlist_wrappers.py\n")
        out.write("config rbt_gate_mixed;\n")
        out.write("  design rtllib.tb_top;\n")
        out.write("  default liblist rtllib gatelib work;\n")
        for pair in args.units:
            unit = pair.split("=", 1)[0]
            if unit not in INSTANCES:
                sys.exit(f"wrappers: no instance of {unit} in the top level")
            out.write(f"  instance tb_top.u_dut.{INSTANCES[unit]} use gatelib.{unit};\n")
        out.write("endconfig\n")


if __name__ == "__main__":
    main()
