#!/usr/bin/env python3
# Upset harness of one unit netlist

import argparse
import os
import random
import re
import sys

# Kinds of triplicated register, first match on "unit:register path"
KINDS = [
    ("group boundary", r"^rbt_group_inputs:"),
    ("walk table control", r"(^rbt_(walk|walk_table|regs_walk):|u_walk\.)"),
    ("calibration change queue", r"u_queue_state$"),
    ("calibration bank and table control",
     r"(^rbt_(calib|calib_table|calib_hist|calib_engine|regs_calib):|u_calib\.|u_table\.|u_hist\.|u_engine\.)"),
    ("framer frame state", r"(^rbt_stream_framer:|u_framer\.)u_state$"),
    ("configuration", r"u_(shadow|active|run_shadow|run_active|pack_shadow|pack_active|irq_mask|rate_gate)$"),
    ("time counters", r"[:.]u_(count|toggle|core|frame|phase)$"),
    ("state machines", r"[:.]u_(state|state_q|ctrl_q|control|warm|busy|settle|open)$"),
    ("pointers",
     r"[:.]u_(write_ptr|read_ptr|fill|ptr|pointers|heads|index|fill_q|frag_head|"
     r"status_head|status_data|flush_tail|fill_check)$"),
]

FLOP_CELL = "DFFASRHQNx1_ASAP7_75t_R"
FLAG_PORT = re.compile(r"tmr_error|mismatch")
# Outputs that follow the voter flags, left out of the comparison; the registers flag through
# their disagreement counter, which a probe reads
UNIT_IGNORED = {"rbt_regs": ["irq_o"]}
PROBED_UNITS = {"rbt_regs"}
RARE_PORT = re.compile(r"reset|clear|abort|flush")


def kind_of(unit, register):
    for kind, pattern in KINDS:
        if re.search(pattern, f"{unit}:{register}"):
            return kind
    return "other"


def read_ports(text, unit):
    head = re.search(r"^module\s+" + re.escape(unit) + r"\s*\((.*?)\);", text, re.S | re.M)
    if not head:
        sys.exit(f"harness: module {unit} not found")
    ports = []
    body = text[head.end():]
    for line in body.splitlines():
        line = line.strip()
        if not line:
            continue
        match = re.match(r"(input|output)\s+(\[(\d+):(\d+)\]\s+)?(.+);$", line)
        if not match:
            if line.startswith(("wire", "reg", "supply", "assign")) or re.match(r"\w+\s+\\?\S+\s*\(", line):
                break
            continue
        width = int(match.group(3)) - int(match.group(4)) + 1 if match.group(2) else 1
        for name in match.group(5).split(","):
            ports.append((match.group(1), name.strip(), width))
    if not ports:
        sys.exit(f"harness: no ports read for {unit}")
    return ports


def read_copies(text):
    copies = []
    pattern = re.compile(
        r"^\s*(DFF\w+)\s+\\(\S+)\.copy([012])_q(?:\[(\d+)\])?(\S*)\s*\(", re.M)
    for match in pattern.finditer(text):
        cell, register, copy, index, suffix = match.groups()
        instance = f"{register}.copy{copy}_q" + (f"[{index}]" if index is not None else "") + suffix
        copies.append((cell, register, int(copy), int(index or 0), instance))
    return copies


def write_copies(path, unit, copies):
    with open(path, "w") as out:
        for cell, register, copy, index, instance in copies:
            out.write(f"{unit}\t{register}\t{copy}\t{index}\t{cell}\t{kind_of(unit, register)}\t{instance}\n")


def clock_of(name):
    return "clk_fast" if name == "clk_fast_i" else "clk_core"


def write_ports(path, unit, ports):
    lines = []
    resets = [name for direction, name, _ in ports if direction == "input" and name.startswith("rst_")]
    clocks = [name for direction, name, _ in ports if direction == "input" and name.startswith("clk")]
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in resets and name not in clocks]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    flags = [name for name, _ in outputs if FLAG_PORT.search(name)]
    ignored = flags + UNIT_IGNORED.get(unit, [])

    # Declarations
    for name, width in inputs:
        lines.append(f"logic [{width - 1}:0] in_{name};")
    for name, width in outputs:
        lines.append(f"wire [{width - 1}:0] ref_{name};")
        lines.append(f"wire [{width - 1}:0] hit_{name};")
    for name, width in inputs:
        lines.append(f"logic [{width - 1}:0] seen_high_{name} = '0;")
        lines.append(f"logic [{width - 1}:0] seen_low_{name} = '0;")
    lines.append(f'localparam string UNIT = "{unit}";')
    lines.append(f"localparam int unsigned FLAG_PORTS = {len(flags)};")
    lines.append(f"localparam int unsigned INPUT_BITS = {sum(width for _, width in inputs)};")

    # Twin instances
    for twin in ("ref", "hit"):
        connections = [f".{name}({clock_of(name)})" for name in clocks]
        connections += [f".{name}(rst_n)" for name in resets]
        connections += [f".{name}(in_{name})" for name, _ in inputs]
        connections += [f".{name}({twin}_{name})" for name, _ in outputs]
        lines.append(f"{unit} u_{twin} (")
        lines.append("    " + ",\n    ".join(connections))
        lines.append(");")

    # Random inputs, rare for resets, clears and aborts
    lines.append("task automatic drive_inputs();")
    for name, width in inputs:
        words = (width + 31) // 32
        value = "{" + ", ".join(["$urandom"] * words) + "}"
        if RARE_PORT.search(name):
            lines.append(f"  in_{name} = ($urandom_range(49) == 0) ? {width}'({value}) : '0;")
        else:
            lines.append(f"  in_{name} = {width}'({value});")
    lines.append("endtask")

    lines.append("task automatic clear_inputs();")
    for name, _ in inputs:
        lines.append(f"  in_{name} = '0;")
    lines.append("endtask")

    # Input bits seen at both levels, so that no input is left undriven
    lines.append("task automatic record_inputs();")
    for name, _ in inputs:
        lines.append(f"  seen_high_{name} |= in_{name};")
        lines.append(f"  seen_low_{name} |= ~in_{name};")
    lines.append("endtask")

    lines.append("function automatic int unsigned toggled_bits();")
    lines.append("  return 0" + "".join(f" + $countones(seen_high_{name} & seen_low_{name})" for name, _ in inputs) + ";")
    lines.append("endfunction")

    lines.append("function automatic string untoggled_inputs();")
    lines.append('  string names = "";')
    for name, width in inputs:
        lines.append(f"  if ((seen_high_{name} & seen_low_{name}) !== {width}'('1)) names = {{names, \" {name}\"}};")
    lines.append("  return names;")
    lines.append("endfunction")

    # Output comparison, flags apart
    lines.append("function automatic string differing_output();")
    for name, _ in outputs:
        if name not in ignored:
            lines.append(f'  if (ref_{name} !== hit_{name}) return "{name}";')
    lines.append('  return "";')
    lines.append("endfunction")

    # A flag port may be a vector of mismatch bits; a bit raised in the disturbed twin alone counts
    lines.append("function automatic bit flag_raised();")
    lines.append("  return 1'b0" + "".join(f" || (|(hit_{name} & ~ref_{name}) === 1'b1)" for name in flags) + ";")
    lines.append("endfunction")

    # The disturbed twin may keep a flag once it has seen an upset
    lines.append("function automatic bit flags_quiet(input bit upset_done);")
    lines.append("  return 1'b1" + "".join(f" && ref_{name} === '0 && (upset_done || hit_{name} === '0)" for name in flags) + ";")
    lines.append("endfunction")

    lines.append("function automatic bit flags_known();")
    lines.append("  return 1'b1" + "".join(f" && !$isunknown(ref_{name})" for name in flags) + ";")
    lines.append("endfunction")

    with open(path, "w") as out:
        out.write("// Ports and twins of the unit netlist, written by dv/gate/unit_harness.py\n")
        out.write("\n".join(lines) + "\n")


def write_flops(path, unit, copies, seed):
    # Pick a random bit of each copy of every register
    registers = {}
    for cell, register, copy, index, instance in copies:
        registers.setdefault(register, []).append((cell, copy, index, instance))
    draw = random.Random(seed)
    chosen = []
    for register in sorted(registers):
        bits = sorted({index for _, _, index, _ in registers[register]})
        for copy in range(3):
            index = draw.choice(bits)
            match = [entry for entry in registers[register] if entry[1] == copy and entry[2] == index]
            if not match:
                sys.exit(f"harness: {register} bit {index} has no copy {copy}")
            cell, _, _, instance = match[0]
            if cell != FLOP_CELL:
                sys.exit(f"harness: {instance} is a {cell}, the upset needs {FLOP_CELL}")
            chosen.append((register, copy, index, instance, kind_of(unit, register)))

    lines = [f"localparam int unsigned UPSETS = {len(chosen)};",
             "string upset_register[UPSETS];",
             "string upset_kind[UPSETS];",
             "int unsigned upset_copy[UPSETS];",
             "int unsigned upset_bit[UPSETS];",
             "initial begin"]
    for number, (register, copy, index, _, kind) in enumerate(chosen):
        lines.append(f'  upset_register[{number}] = "{register}";')
        lines.append(f'  upset_kind[{number}] = "{kind}";')
        lines.append(f"  upset_copy[{number}] = {copy};")
        lines.append(f"  upset_bit[{number}] = {index};")
    lines.append("end")

    # Stored bit of the upset copy in either twin
    for twin in ("ref", "hit"):
        lines.append(f"function automatic logic {twin}_state(input int unsigned number);")
        lines.append("  case (number)")
        for number, (_, _, _, instance, _) in enumerate(chosen):
            lines.append(f"    {number}: return !u_{twin}.\\{instance} .QN;")
        lines.append("    default: return 1'bx;")
        lines.append("  endcase")
        lines.append("endfunction")
    # An upset forces the cell's own set or clear for a moment, so only a clock edge can
    # restore the stored bit; a force held on the output would hide that.
    lines.append("task automatic upset_force(input int unsigned number, input logic value);")
    lines.append("  case (number)")
    for number, (_, _, _, instance, _) in enumerate(chosen):
        lines.append(f"    {number}: if (value) force u_hit.\\{instance} .int_fwire_r = 1'b1;")
        lines.append(f"       else force u_hit.\\{instance} .int_fwire_s = 1'b1;")
    lines.append("    default: ;")
    lines.append("  endcase")
    lines.append("endtask")
    lines.append("task automatic upset_release(input int unsigned number);")
    lines.append("  case (number)")
    for number, (_, _, _, instance, _) in enumerate(chosen):
        lines.append(f"    {number}: begin")
        lines.append(f"      release u_hit.\\{instance} .int_fwire_r;")
        lines.append(f"      release u_hit.\\{instance} .int_fwire_s;")
        lines.append("    end")
    lines.append("    default: ;")
    lines.append("  endcase")
    lines.append("endtask")

    with open(path, "w") as out:
        out.write("// Upset copies of the unit netlist, written by dv/gate/unit_harness.py\n")
        out.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--copies-only", action="store_true")
    args = parser.parse_args()

    with open(args.netlist) as source:
        text = source.read()
    os.makedirs(args.out, exist_ok=True)
    ports = read_ports(text, args.unit)
    copies = read_copies(text)
    write_copies(f"{args.out}/copies.tsv", args.unit, copies)
    if args.copies_only:
        return
    if not copies:
        print(f"harness: {args.unit} holds no triplicated register")
        return
    write_ports(f"{args.out}/rbt_gate_unit_ports.svh", args.unit, ports)
    write_flops(f"{args.out}/rbt_gate_unit_flops.svh", args.unit, copies, args.seed)
    registers = len({copy[1] for copy in copies})
    print(f"harness: {args.unit} has {len(ports)} ports, {len(copies)} copy flip-flops in {registers} registers")
    print_roles(args.unit, ports)


def print_roles(unit, ports):
    # Name the role that each port takes in the harness
    roles = {}
    for direction, name, width in ports:
        if direction == "input" and name.startswith("clk"):
            role = f"clock {clock_of(name)}"
        elif direction == "input" and name.startswith("rst_"):
            role = "reset"
        elif direction == "input":
            role = "rare input" if RARE_PORT.search(name) else "random input"
        elif FLAG_PORT.search(name):
            role = "flag"
        elif name in UNIT_IGNORED.get(unit, []):
            role = "ignored output"
        else:
            role = "compared output"
        roles.setdefault(role, []).append(f"{name}[{width}]" if width > 1 else name)
    for role in sorted(roles):
        print(f"harness: {unit} {role}: {' '.join(roles[role])}")
    if unit in PROBED_UNITS:
        print(f"harness: {unit} flags upsets through its probe in rbt_gate_unit_hooks.svh")
    elif "flag" not in roles:
        sys.exit(f"harness: {unit} has no tmr_error or mismatch output to flag an upset")


if __name__ == "__main__":
    main()
