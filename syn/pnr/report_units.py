#!/usr/bin/env python3
# Layout sign-off table of the units

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
# Setup and hold are the worst over every path group, recovery and removal included
CHECKS = ("setup", "hold", "recovery", "removal")
FIGURES = (["unit", "cells", "area", "recovery_checks", "async_pins", "async_exempt", "async_timed"]
           + [f"{kind} {corner}" for corner in CORNERS for kind in CHECKS] + ["unrouted"])
# A flip-flop instance named after a copy of rbt_tmr_reg (tie cells beside it carry the name too)
INSTANCE = re.compile(r"^\s*\w*DFF\w*\s+\\?(\S*copy([012])_q\S*)\s*\(")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


class ReportError(Exception):
    pass


# Read the per-corner report that unit_report.tcl writes after the final stage
def read_unit_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(unit|cells|area|unrouted|recovery_checks|async_\w+"
                             r"|(?:setup|hold|recovery|removal) (?:WC|BC)) (\S+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        figures[match.group(1)] = match.group(2)
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    check_async(path, figures)
    return figures


# Refuse a report whose recovery and removal checks were off or could not be read, or that
# leaves an asynchronous pin untimed other than those behind the unit's asynchronous ports
def check_async(path, figures):
    if figures["recovery_checks"] != "on":
        raise ReportError(f"{path}: recovery and removal checks are {figures['recovery_checks']}")
    unread = [name for name in FIGURES if figures[name] == "unreadable"]
    if unread:
        raise ReportError(f"{path}: unreadable {', '.join(unread)}")
    pins = int(figures["async_pins"])
    expected = pins - int(figures["async_exempt"])
    timed = int(figures["async_timed"])
    if timed < expected:
        raise ReportError(f"{path}: {expected - timed} of {expected} asynchronous pins have "
                          "no recovery check")
    for corner in CORNERS:
        for kind in ("recovery", "removal"):
            if expected > 0 and figures[f"{kind} {corner}"] == "none":
                raise ReportError(f"{path}: no {kind} path at {corner}")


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


# Count the registers of each triplicated copy in a netlist
def count_copies(path):
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    counts = [0, 0, 0]
    with path.open(errors="replace") as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if match:
                counts[int(match.group(2))] += 1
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


def slack(value):
    # A corner with no constrained path of the kind has nothing to miss
    return None if value == "none" else float(value)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report_units.py PNR_DIR UNIT..")
    root = Path(sys.argv[1])
    header = f"{'unit':<20} {'cells':>8} {'area um2':>10}"
    for corner in CORNERS:
        header += (f" {'setup ' + corner:>9} {'hold ' + corner:>8}"
                   f" {'recov ' + corner:>9} {'remov ' + corner:>8}")
    header += f" {'resets':>11} {'DRC':>5} {'unrouted':>8} {'copies':>11} {'time s':>7}  result"
    print(header)
    failed = []
    for unit in sys.argv[2:]:
        base = Path("asap7") / unit / "base"
        try:
            figures = read_unit_report(root / unit / "reports" / base / "6_unit.rpt")
            drc = read_drc_count(root / unit / "logs" / base / "5_2_route.json",
                                 root / unit / "reports" / base / "5_route_drc.rpt")
            run_time = read_run_time(root / unit / "logs" / base)
            synthesized = count_copies(root / unit / "results" / base / "1_2_yosys.v")
            routed = count_copies(root / unit / "results" / base / "6_final.v")
        except (ReportError, ValueError) as error:
            print(f"{unit:<20} FAIL: {error}")
            failed.append(unit)
            continue
        slacks = [slack(figures[f"{kind} {corner}"]) for corner in CORNERS for kind in CHECKS]
        unrouted = int(figures["unrouted"])
        # Every copy of a triplicated register must reach the routed netlist
        copies_kept = routed == synthesized and len(set(routed)) == 1
        passed = (all(value is None or value >= 0 for value in slacks)
                  and drc == 0 and unrouted == 0 and copies_kept)
        row = f"{unit:<20} {int(figures['cells']):>8} {float(figures['area']):>10.1f}"
        for index, value in enumerate(slacks):
            width = 9 if index % 2 == 0 else 8
            row += f" {'-' if value is None else f'{value:.1f}':>{width}}"
        copies = f"{sum(routed)}/{sum(synthesized)}"
        # Set and reset pins with a recovery check, of every one that is not tied off
        resets = f"{figures['async_timed']}/{figures['async_pins']}"
        row += f" {resets:>11} {drc:>5} {unrouted:>8} {copies:>11} {run_time:>7.0f}  {'pass' if passed else 'FAIL'}"
        print(row)
        if not passed:
            failed.append(unit)
    if failed:
        print(f"pnr: {len(failed)} of {len(sys.argv) - 2} units fail: {' '.join(failed)}")
        return 1
    print(f"pnr: all {len(sys.argv) - 2} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
