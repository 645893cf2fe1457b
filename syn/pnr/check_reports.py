#!/usr/bin/env python3
"""Pass or fail one finished layout from the flow's reports."""

import argparse
import os
import re
import sys

CORNERS = ("slow", "fast")

SIGNOFF_LINES = {
    "nets": re.compile(r"^nets (\d+) without_wire (\d+)$"),
    "design_is_routed": re.compile(r"^design_is_routed ([01])$"),
    "setup": re.compile(r"^setup (\w+) (-?\d+\.\d+)$"),
    "hold": re.compile(r"^hold (\w+) (-?\d+\.\d+)$"),
    "die": re.compile(r"^die \d+\.\d+ \d+\.\d+ \d+$"),
    "core": re.compile(r"^core \d+\.\d+ \d+\.\d+ \d+$"),
    "cells": re.compile(r"^cells \d+ \d+$"),
    "macros": re.compile(r"^macros \d+ \d+$"),
    "utilization": re.compile(r"^utilization \d+\.\d+$"),
}

ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
DRC_ENTRY = re.compile(r"^\s*violation type:")
# rails beside a macro that no via joins to the straps above
UNVIAED_RAILS = re.compile(r"\bPDN-0257\b")
DRC_DETAIL = re.compile(r"^\s*(srcs:|bbox|layer|comment|cell|type|\(|-|Total)")


def read_signoff(path, faults):
    figures = {"setup": {}, "hold": {}}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text:
                continue
            kind = text.split()[0]
            pattern = SIGNOFF_LINES.get(kind)
            found = pattern.match(text) if pattern else None
            if not found:
                faults.append("%s:%d: cannot read '%s'" % (path, number, text))
                continue
            if kind == "nets":
                figures["nets"] = int(found.group(1))
                figures["open"] = int(found.group(2))
            elif kind == "design_is_routed":
                figures["routed"] = found.group(1) == "1"
            elif kind in ("setup", "hold"):
                figures[kind][found.group(1)] = float(found.group(2))
    return figures


def count_drc(path, faults):
    count = 0
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip():
                continue
            if DRC_ENTRY.match(text):
                count += 1
            elif not DRC_DETAIL.match(text):
                faults.append("%s:%d: cannot read '%s'" % (path, number, text.rstrip()))
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True, help="the flow's log folder of one design")
    parser.add_argument("reports", help="the flow's report folder of one design")
    args = parser.parse_args()

    faults = []
    pdn_log = os.path.join(args.logs, "2_4_floorplan_pdn.log")
    if not os.path.isfile(pdn_log):
        faults.append("%s is missing" % pdn_log)
    else:
        unviaed = 0
        with open(pdn_log) as handle:
            for text in handle:
                if UNVIAED_RAILS.search(text):
                    unviaed += 1
                    faults.append("power grid: " + text.strip())
                elif "Cut off from the main part" in text:
                    faults.append("power grid: " + text.strip())
        print("power grid warnings of rails without vias (PDN-0257) %d" % unviaed)
    signoff = os.path.join(args.reports, "6_signoff.rpt")
    drc = os.path.join(args.reports, "5_route_drc.rpt")
    for path in (signoff, drc):
        if not os.path.isfile(path):
            faults.append("%s is missing" % path)
    if not os.path.isfile(signoff) or not os.path.isfile(drc):
        print("\n".join(faults))
        print("layout check FAILED")
        return 1

    figures = read_signoff(signoff, faults)
    violations = count_drc(drc, faults)

    # the router's own count after its last iteration
    route_log = os.path.join(args.logs, "5_2_route.log")
    logged = None
    if os.path.isfile(route_log):
        with open(route_log) as handle:
            for text in handle:
                found = ROUTE_VIOLATIONS.search(text)
                if found:
                    logged = int(found.group(1))
    if logged is None:
        faults.append("%s gives no violation count" % route_log)
    elif logged != violations:
        faults.append("the router logged %d violations and its report lists %d" % (logged, violations))

    if "nets" not in figures or "routed" not in figures:
        faults.append("%s has no routing figures" % signoff)
    else:
        print("nets %d, without wires %d, routed: %s"
              % (figures["nets"], figures["open"], "yes" if figures["routed"] else "no"))
        if figures["open"] != 0 or not figures["routed"]:
            faults.append("not every net is routed")

    print("router DRC violations %d" % violations)
    if violations != 0:
        faults.append("the router reports %d DRC violations" % violations)

    for kind in ("setup", "hold"):
        for corner in CORNERS:
            slack = figures[kind].get(corner)
            if slack is None:
                faults.append("no %s slack at the %s corner" % (kind, corner))
                continue
            print("%s slack at the %s corner %.3f ns" % (kind, corner, slack))
            if slack < 0:
                faults.append("%s slack at the %s corner is negative" % (kind, corner))

    if faults:
        print("\n".join(faults))
        print("layout check FAILED")
        return 1
    print("layout check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
