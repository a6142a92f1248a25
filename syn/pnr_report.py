#!/usr/bin/env python3
"""Sign-off table of the routed default build, read from the layout's reports."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCKS = ("main_clk", "sleep_clk")
CHECKS = ("setup", "hold")
STAGE = Path("reports") / "asap7" / "rbl_psm" / "base"

SLACK_LINE = re.compile(
    r"^slack (\S+) (\S+) (setup|hold) worst (-?[\d.]+) tns (-?[\d.]+) failing (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")
CELLS_LINE = re.compile(r"^cells (\d+) area ([\d.]+)$")
MARGIN_LINE = re.compile(r"^margin (\S+) (\S+) near (\d+) registers (-?[\d.]+|none)$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    margin = {}
    unrouted = None
    cells = None
    for line in path.read_text().splitlines():
        if match := SLACK_LINE.match(line):
            corner, clock, check = match.group(1, 2, 3)
            slack[corner, clock, check] = (float(match[4]), float(match[5]), int(match[6]))
        elif match := MARGIN_LINE.match(line):
            margin[match[1], match[2]] = (int(match[3]), match[4])
        elif match := UNROUTED_LINE.match(line):
            unrouted = int(match[1])
        elif match := CELLS_LINE.match(line):
            cells = (int(match[1]), float(match[2]))
        elif line.startswith(("slack ", "margin ", "unrouted ", "cells ")):
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    for key in [(corner, clock, check) for corner in CORNERS for clock in CLOCKS
                for check in CHECKS]:
        if key not in slack:
            raise ReportError(f"{path.name}: no {key[2]} slack for {key[1]} at {key[0]}")
    for key in [(corner, clock) for corner in CORNERS for clock in CLOCKS]:
        if key not in margin:
            raise ReportError(f"{path.name}: no setup margin for {key[1]} at {key[0]}")
    if unrouted is None:
        raise ReportError(f"{path.name}: no count of unrouted nets")
    if cells is None:
        raise ReportError(f"{path.name}: no cell count and area")
    return slack, margin, unrouted, cells


def read_drc(path):
    # The router writes the file at its last iteration, empty when it is clean
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines()
               if line.startswith("violation type"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="work folder of the layout")
    args = parser.parse_args()
    reports = args.work / STAGE

    try:
        slack, margin, unrouted, (cells, area) = read_signoff(reports / "6_signoff.rpt")
        drc = read_drc(reports / "5_route_drc.rpt")
    except ReportError as error:
        print(f"FAIL: {error}")
        return 1

    print(f"{'corner':<7}{'clock':<11}{'setup WNS':>11}{'setup TNS':>11}"
          f"{'hold WNS':>11}{'hold TNS':>11}")
    failures = []
    for corner in CORNERS:
        for clock in CLOCKS:
            setup = slack[corner, clock, "setup"]
            hold = slack[corner, clock, "hold"]
            print(f"{corner:<7}{clock:<11}{setup[0]:>11.1f}{setup[1]:>11.1f}"
                  f"{hold[0]:>11.1f}{hold[1]:>11.1f}")
            for check, (worst, _, failing) in (("setup", setup), ("hold", hold)):
                if worst < 0:
                    failures.append(f"{check} at {corner} on {clock}: {failing} endpoints, "
                                    f"worst {worst:.1f} ps")
    print("slack in ps")
    for corner in CORNERS:
        near, internal = margin[corner, "main_clk"]
        print(f"{corner} main_clk setup endpoints within 10% of the period: {near}, "
              f"worst path between registers: {internal} ps")
    print(f"unrouted nets   {unrouted}")
    print(f"DRC violations  {drc}")
    print(f"cells           {cells}")
    print(f"area            {area:.1f} um2")

    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for failure in failures:
        print(f"FAIL: {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
