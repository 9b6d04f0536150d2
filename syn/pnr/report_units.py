#!/usr/bin/env python3
# Layout sign-off table of the units

import fnmatch
import json
import math
import re
import sys
from pathlib import Path

# Sign-off figures, times in ps
CORNERS = ("WC", "BC")
PERIODS = {"clk_fast": 1607.5, "clk_core": 3215.0}
CLOCK_OF_PORT = {"clk_fast_i": "clk_fast", "clk_core_i": "clk_core"}
UNCERTAINTY = {"setup": 40.0, "hold": 10.0}
MAX_SHARE = 0.30
MIN_SHARE = 0.02
TOLERANCE = 1e-3

# Data ports that belong to clk_fast, by unit; every other data port belongs to the unit's one
# clock, or to clk_core where the unit has both
FAST_PORTS = {
    "rbt_time_base": ("coarse_tag_o*", "now_fast_o*", "core_toggle_o", "core_in_reset_i",
                      "rst_fast_ni"),
    "rbt_reset_ctrl": ("rst_fast_no", "core_in_reset_o", "rst_fast_ni"),
    "rbt_group": ("tap_valid_i*", "tap_snapshot_i*", "tap_cycle_i*", "now_fast_i*",
                  "core_in_reset_i", "core_toggle_i", "rst_fast_ni"),
    "rbt_group_inputs": ("core_taking_o",),
}

# The chip reset pins of rbt_reset_ctrl may be false paths; no other exception is allowed
FALSE_PATH_PORTS = {"rbt_reset_ctrl": {"rst_fast_ni", "rst_core_ni"}}
EXCEPTIONS = {"set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups", "set_clock_sense",
              "set_sense", "set_data_check", "set_max_time_borrow"}

# Setup and hold are the worst over every path group, recovery and removal included
CHECKS = ("setup", "hold", "recovery", "removal")
COUNTS = ("cells", "async_pins", "async_exempt", "async_timed", "registers", "registers_clocked",
          "copy0", "copy1", "copy2", "unrouted")
WIRING = ("wiring_faults", "drc_not_counted")
FIGURES = (["unit", "area", "recovery_checks", "unclocked_check", "unconstrained_check"]
           + list(COUNTS) + [f"{kind} {corner}" for corner in CORNERS for kind in CHECKS])
FIGURE_LINE = re.compile(r"(unit|cells|area|unrouted|recovery_checks|async_\w+|registers\w*"
                         r"|copy[012]|\w+_check|(?:setup|hold|recovery|removal) \w+) (\S+)")
PORT_LINE = re.compile(r"port (in|out) (\S+)")

# A flip-flop instance named after a copy of rbt_tmr_reg (tie cells beside it carry the name too)
INSTANCE = re.compile(r"^\s*\w*DFF\w*\s+\\?(\S*copy([012])_q\S*)\s*\(")
MODULE = re.compile(r"^module\s+\\?(\S+?)\s*\(")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


class ReportError(Exception):
    pass


# Take the lines of a report that must be whole, without its closing line
def report_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if not lines or lines[-1] != "end":
        raise ReportError(f"{path}: report ends early")
    return lines[:-1]


# Read the report that unit_report.tcl writes after the final stage
def read_unit_report(path, unit):
    figures = {}
    ports = {"in": [], "out": []}
    for number, line in enumerate(report_lines(path), 1):
        port = PORT_LINE.fullmatch(line)
        if port:
            ports[port.group(1)].append(port.group(2))
            continue
        match = FIGURE_LINE.fullmatch(line)
        if not match or match.group(1) not in FIGURES:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        if match.group(1) in figures:
            raise ReportError(f"{path}:{number}: {match.group(1)} given twice")
        figures[match.group(1)] = match.group(2)
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    if figures["unit"] != unit:
        raise ReportError(f"{path}: report of {figures['unit']}, not of {unit}")
    unread = [name for name in FIGURES if figures[name] == "unreadable"]
    if unread:
        raise ReportError(f"{path}: unreadable {', '.join(unread)}")
    return parse_figures(path, figures), ports


# Turn every count, area and slack into a number
def parse_figures(path, figures):
    values = dict(figures)
    for name in FIGURES:
        text = figures[name]
        try:
            if name in COUNTS:
                values[name] = int(text)
            elif name == "area" or name.split()[0] in CHECKS and text != "none":
                values[name] = float(text)
                if not math.isfinite(values[name]):
                    raise ValueError(text)
        except ValueError:
            raise ReportError(f"{path}: {name} is not a number: {text!r}") from None
    for name, words in (("recovery_checks", ("on", "off")),
                        ("unclocked_check", ("clean", "warning")),
                        ("unconstrained_check", ("clean", "warning"))):
        if values[name] not in words:
            raise ReportError(f"{path}: {name} is {values[name]!r}")
    return values


# Name every check of the report that did not run, found no path or found a fault, apart from
# slack, routing and copies
def check_figures(unit, values):
    causes = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if values[f"{kind} {corner}"] == "none":
                causes.append(f"no {kind} path at {corner}")
    if values["recovery_checks"] != "on":
        causes.append(f"recovery and removal checks are {values['recovery_checks']}")
    if values["unclocked_check"] != "clean":
        causes.append("the timer finds register clock pins without a clock (6_unit_checks.rpt)")
    if values["unconstrained_check"] != "clean":
        causes.append("the timer finds unconstrained endpoints (6_unit_checks.rpt)")
    if values["registers_clocked"] != values["registers"]:
        causes.append(f"{values['registers'] - values['registers_clocked']} of "
                      f"{values['registers']} register clock pins have no clock")

    # Every set and reset pin that is not tied off needs a recovery check, except those behind
    # the chip reset pins
    if values["async_exempt"] > 0 and unit not in FALSE_PATH_PORTS:
        causes.append(f"{values['async_exempt']} asynchronous pins are exempt from recovery "
                      "checks")
    expected = values["async_pins"] - values["async_exempt"]
    timed = values["async_timed"]
    if timed < expected:
        causes.append(f"{expected - timed} of {expected} asynchronous pins have no recovery check")
    for corner in CORNERS:
        for kind in ("recovery", "removal"):
            if expected > 0 and values[f"{kind} {corner}"] == "none":
                causes.append(f"no {kind} path at {corner}")
    return causes


# Split a command into Tcl words, keeping bracketed and braced groups whole
def tcl_words(text):
    words = []
    word = ""
    depth = 0
    for char in text:
        if char in "[{":
            depth += 1
        elif char in "]}":
            depth -= 1
        if depth < 0:
            raise ValueError(f"unbalanced brackets in {text!r}")
        if char.isspace() and depth == 0:
            if word:
                words.append(word)
            word = ""
        else:
            word += char
    if depth != 0:
        raise ValueError(f"unbalanced brackets in {text!r}")
    if word:
        words.append(word)
    return words


# Name the objects of one word as (kind, name) pairs
def tcl_objects(word):
    if word.startswith("[list ") and word.endswith("]"):
        return [item for inner in tcl_words(word[6:-1]) for item in tcl_objects(inner)]
    match = (re.fullmatch(r"\[get_(ports|clocks|pins|cells|nets)\s+\{([^{}]*)\}\]", word)
             or re.fullmatch(r"\[get_(ports|clocks|pins|cells|nets)\s+([^\s{}\[\]]+)\]", word))
    if match:
        return [(match.group(1), name) for name in match.group(2).split()]
    if re.fullmatch(r"\{[^{}\[\]]*\}|[^\s{}\[\]]+", word):
        return [("name", name) for name in word.strip("{}").split()]
    raise ValueError(f"unparsed object {word!r}")


# Sort the words after a command into valued options, flags and the rest
def tcl_options(words, valued, flags):
    values = {}
    given = set()
    rest = []
    index = 0
    while index < len(words):
        word = words[index]
        if re.fullmatch(r"-[a-z_]+", word):
            if word in valued and index + 1 < len(words):
                values[word] = words[index + 1]
                index += 1
            elif word in flags:
                given.add(word)
            else:
                raise ValueError(f"option {word} is not checked")
        else:
            rest.append(word)
        index += 1
    return values, given, rest


# Read the constraints that the timer held, as write_sdc gave them back
def read_constraints(path, unit):
    if not path.is_file():
        raise ReportError(f"missing constraints {path}")
    constraints = {"design": None, "clocks": {}, "uncertainty": {}, "delays": {},
                   "exceptions": [], "propagated": set()}
    for line in path.read_text().replace("\\\n", " ").splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        try:
            read_constraint(constraints, tcl_words(line))
        except (ValueError, IndexError) as error:
            raise ReportError(f"{path}: {error}: {shorten(line)}") from None
    if constraints["design"] != unit:
        raise ReportError(f"{path}: constraints of {constraints['design']}, not of {unit}")
    return constraints


def read_constraint(constraints, words):
    command, arguments = words[0], words[1:]
    if command == "current_design":
        constraints["design"] = arguments[0]
    elif command == "create_clock":
        values, _, rest = tcl_options(arguments, {"-name", "-period", "-waveform"}, set())
        if "-name" not in values or "-period" not in values:
            raise ValueError("clock without a name or period")
        name = values["-name"]
        if name in constraints["clocks"]:
            raise ValueError(f"clock {name} defined twice")
        sources = [item for word in rest for item in tcl_objects(word)]
        if any(kind != "ports" for kind, _ in sources):
            raise ValueError(f"clock {name} is not on a port")
        waveform = [float(edge) for edge in values.get("-waveform", "").strip("{}").split()]
        constraints["clocks"][name] = {"period": float(values["-period"]), "waveform": waveform,
                                       "ports": [port for _, port in sources]}
    elif command == "set_clock_uncertainty":
        _, given, (value, clocks) = tcl_options(arguments, set(), {"-setup", "-hold"})
        kinds = [flag[1:] for flag in given] or list(UNCERTAINTY)
        for _, clock in tcl_objects(clocks):
            for kind in kinds:
                constraints["uncertainty"][clock, kind] = float(value)
    elif command == "set_propagated_clock":
        for kind, name in tcl_objects(arguments[-1]):
            if kind not in ("clocks", "name"):
                raise ValueError(f"propagated clock on {kind}")
            constraints["propagated"].add(name)
    elif command in ("set_input_delay", "set_output_delay"):
        direction = "in" if command == "set_input_delay" else "out"
        values, given, (value, ports) = tcl_options(
            arguments, {"-clock"}, {"-min", "-max", "-rise", "-fall", "-add_delay"})
        if "-clock" not in values:
            raise ValueError("port delay without a clock")
        (_, clock), = tcl_objects(values["-clock"])
        limits = [flag[1:] for flag in given & {"-min", "-max"}] or ["min", "max"]
        edges = [flag[1:] for flag in given & {"-rise", "-fall"}] or ["rise", "fall"]
        for kind, port in tcl_objects(ports):
            if kind != "ports":
                raise ValueError(f"port delay on {kind}")
            for limit in limits:
                for edge in edges:
                    constraints["delays"].setdefault((port, direction, limit, edge), []).append(
                        (clock, float(value)))
    elif command in EXCEPTIONS:
        constraints["exceptions"].append(words)
    else:
        raise ValueError(f"constraint {command} is not checked")


def shorten(text, width=120):
    text = " ".join(text.split())
    return text if len(text) <= width else text[:width - 3] + "..."


# True for a false path from the chip reset pins of the unit that may have one
def allowed_exception(unit, words):
    if len(words) != 3 or words[:2] != ["set_false_path", "-from"]:
        return False
    sources = tcl_objects(words[2])
    return (len(sources) > 0 and all(kind == "ports" for kind, _ in sources)
            and {name for _, name in sources} <= FALSE_PATH_PORTS.get(unit, set()))


# Check the clocks, uncertainty, exceptions and the delays of every port but the clocks; return
# the faults and how many data ports have all their delays
def check_constraints(unit, constraints, ports):
    problems = []
    for name, clock in constraints["clocks"].items():
        if name not in PERIODS:
            problems.append(f"clock {name} is not one of {', '.join(PERIODS)}")
            continue
        if abs(clock["period"] - PERIODS[name]) > TOLERANCE:
            problems.append(f"clock {name} has a period of {clock['period']} ps, "
                            f"not {PERIODS[name]}")
        if clock["waveform"] and (len(clock["waveform"]) != 2
                                  or abs(clock["waveform"][0]) > TOLERANCE
                                  or abs(clock["waveform"][1] - PERIODS[name] / 2) > TOLERANCE):
            problems.append(f"clock {name} has the waveform {clock['waveform']}")
        for port in clock["ports"]:
            if CLOCK_OF_PORT.get(port, name) != name:
                problems.append(f"clock {name} is on {port}")
        if clock["ports"] and name not in constraints["propagated"]:
            problems.append(f"clock {name} is ideal in the routed unit")
        for kind, required in UNCERTAINTY.items():
            value = constraints["uncertainty"].get((name, kind))
            if value is None or abs(value - required) > TOLERANCE:
                problems.append(f"clock {name} has a {kind} uncertainty of {value}, not {required}")
    for words in constraints["exceptions"]:
        if not allowed_exception(unit, words):
            problems.append(f"timing exception {shorten(' '.join(words), 80)}")

    clock_ports = {port for clock in constraints["clocks"].values() for port in clock["ports"]}
    data_ports = [(port, direction) for direction in ("in", "out") for port in ports[direction]
                  if port not in clock_ports]
    unit_clocks = {constraints_clock(constraints, port) for port in clock_ports}
    default_clock = unit_clocks.pop() if len(unit_clocks) == 1 else "clk_core"
    complete = 0
    for port, direction in data_ports:
        fast = any(fnmatch.fnmatchcase(port, pattern) for pattern in FAST_PORTS.get(unit, ()))
        faults = port_faults(constraints, port, direction, "clk_fast" if fast else default_clock)
        problems.extend(faults)
        complete += not faults
    return problems, complete, len(data_ports)


# Name the clock that the constraints put on a clock port
def constraints_clock(constraints, port):
    for name, clock in constraints["clocks"].items():
        if port in clock["ports"]:
            return name
    return None


# Name what is wrong with the delays of one port: a missing limit or edge, a clock other than
# the port's own, or a value other than the share of its clock's period (an output's minimum is
# negative, so that the neighbour's hold time is met)
def port_faults(constraints, port, direction, port_clock):
    faults = []
    kind = "input" if direction == "in" else "output"
    for limit in ("min", "max"):
        missing = []
        for edge in ("rise", "fall"):
            delays = constraints["delays"].get((port, direction, limit, edge))
            if not delays:
                missing.append(edge)
                continue
            for clock, value in delays:
                if clock != port_clock or clock not in constraints["clocks"]:
                    fault = f"port {port} is timed against {clock}, not {port_clock}"
                else:
                    share = MAX_SHARE if limit == "max" else MIN_SHARE
                    sign = -1 if (limit, kind) == ("min", "output") else 1
                    required = sign * share * PERIODS[clock]
                    if abs(value - required) <= TOLERANCE:
                        continue
                    fault = (f"port {port} has a {limit} {kind} delay of {value} ps against "
                             f"{clock}, not {required:.2f}")
                if fault not in faults:
                    faults.append(fault)
        if missing:
            edges = "" if len(missing) == 2 else f" at the {missing[0]} edge"
            faults.append(f"port {port} has no {limit} {kind} delay{edges}")
    return faults


# Take the violation count of the last detailed-route pass from the stage metrics
# and from the router's own violation report, and keep the larger count
def read_drc_count(path, drc_report):
    for required in (path, drc_report):
        if not required.is_file():
            raise ReportError(f"missing report {required}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    listed = sum(1 for line in drc_report.read_text(errors="replace").splitlines()
                 if line.startswith("violation type"))
    return max(int(metrics[key]), listed)


# Read the wiring check of the routed unit: faults of the metal alone (opens, dead ends) and the
# route faults that the router leaves out of its violation count
def read_wiring_report(path, unit):
    figures = {}
    for number, line in enumerate(report_lines(path), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in ("unit",) + WIRING or words[0] in figures:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        figures[words[0]] = words[1]
    if figures.get("unit") != unit:
        raise ReportError(f"{path}: report of {figures.get('unit')}, not of {unit}")
    counts = {}
    for name in WIRING:
        if not re.fullmatch(r"\d+", figures.get(name, "")):
            raise ReportError(f"{path}: {name} is {figures.get(name)!r}")
        counts[name] = int(figures[name])
    return counts


# Count the registers of each triplicated copy in the netlist of the unit, which must be whole
def count_copies(path, unit):
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    counts = [0, 0, 0]
    modules = []
    last = ""
    with path.open(errors="replace") as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if match:
                counts[int(match.group(2))] += 1
            module = MODULE.match(line)
            if module:
                modules.append(module.group(1))
            if line.strip():
                last = line.strip()
    if unit not in modules:
        raise ReportError(f"{path}: no module {unit}")
    if last != "endmodule":
        raise ReportError(f"{path}: netlist ends early")
    return counts


# Add up the elapsed time of every stage log
def read_run_time(log_dir):
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    seconds = 0.0
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def slack_text(value):
    # Recovery and removal show "-" where no pin has a check
    return "-" if value == "none" else f"{value:.1f}"


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report_units.py PNR_DIR UNIT..")
    root = Path(sys.argv[1])
    header = f"{'unit':<20} {'cells':>8} {'area um2':>10}"
    for corner in CORNERS:
        header += (f" {'setup ' + corner:>9} {'hold ' + corner:>8}"
                   f" {'recov ' + corner:>9} {'remov ' + corner:>8}")
    header += (f" {'clocked':>11} {'ports':>9} {'resets':>11} {'DRC':>5} {'unrouted':>8}"
               f" {'copies':>11} {'time s':>7}  result")
    print(header)
    failed = []
    for unit in sys.argv[2:]:
        base = Path("asap7") / unit / "base"
        reports = root / unit / "reports" / base
        results = root / unit / "results" / base
        try:
            figures, ports = read_unit_report(reports / "6_unit.rpt", unit)
            constraints = read_constraints(reports / "6_unit.sdc", unit)
            drc = read_drc_count(root / unit / "logs" / base / "5_2_route.json",
                                 reports / "5_route_drc.rpt")
            wiring = read_wiring_report(reports / "6_wiring.rpt", unit)
            run_time = read_run_time(root / unit / "logs" / base)
            synthesized = count_copies(results / "1_2_yosys.v", unit)
            routed = count_copies(results / "6_final.v", unit)
            timer = [figures[f"copy{index}"] for index in range(3)]
            if routed != timer:
                raise ReportError(f"copies unreadable: the routed netlist holds {routed}, "
                                  f"the timer {timer}")
        except (ReportError, ValueError, OSError) as error:
            print(f"{unit:<20} FAIL: {error}")
            failed.append(unit)
            continue

        causes = check_figures(unit, figures)
        faults, timed_ports, data_ports = check_constraints(unit, constraints, ports)
        causes += faults
        for corner in CORNERS:
            for kind in CHECKS:
                value = figures[f"{kind} {corner}"]
                if value != "none" and value < 0:
                    causes.append(f"{kind} slack {value:.1f} ps at {corner}")
        if drc:
            causes.append(f"{drc} DRC violations")
        if wiring["wiring_faults"]:
            causes.append(f"{wiring['wiring_faults']} wiring faults (opens or dead ends)")
        if wiring["drc_not_counted"]:
            causes.append(f"{wiring['drc_not_counted']} route faults left out of the DRC count")
        if figures["unrouted"]:
            causes.append(f"{figures['unrouted']} unrouted nets")
        # Every copy of a triplicated register must reach the routed netlist
        if routed != synthesized or len(set(routed)) != 1:
            causes.append(f"copies {routed} routed of {synthesized} synthesized")

        row = f"{unit:<20} {figures['cells']:>8} {figures['area']:>10.1f}"
        for corner in CORNERS:
            for kind, width in zip(CHECKS, (9, 8, 9, 8)):
                row += f" {slack_text(figures[f'{kind} {corner}']):>{width}}"
        clocked = f"{figures['registers_clocked']}/{figures['registers']}"
        timed = f"{timed_ports}/{data_ports}"
        # Set and reset pins with a recovery check, of every one that is not tied off
        resets = f"{figures['async_timed']}/{figures['async_pins']}"
        copies = f"{sum(routed)}/{sum(synthesized)}"
        row += (f" {clocked:>11} {timed:>9} {resets:>11} {drc:>5} {figures['unrouted']:>8}"
                f" {copies:>11} {run_time:>7.0f}  {'FAIL' if causes else 'pass'}")
        print(row)
        if causes:
            more = f" and {len(causes) - 6} more" if len(causes) > 6 else ""
            print(f"{unit:<20} FAIL: {'; '.join(causes[:6])}{more}")
            failed.append(unit)
    if failed:
        print(f"pnr: {len(failed)} of {len(sys.argv) - 2} units fail: {' '.join(failed)}")
        return 1
    print(f"pnr: all {len(sys.argv) - 2} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
