#!/usr/bin/env python3
"""Standard-cell and macro area of both builds, by unit and protection class."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import seu_check  # noqa: E402

CLASSES = ("parity", "triplication", "check", "drain", "crc")
CORE = "u_core"

# Instances that are split into their own instances in the unit table. The
# receive channel holds the DDC, AGC, tracking, symbol sync and sequencer.
SPLIT = ("u_rx",)


def unit_of(name, depth=1):
    """Unit of a cell, from the instance path that synthesis puts in front of
    every cell name. Module instances are named u_*, generate blocks g_*."""
    path = name.split(".")[:-1]
    if not path or path[0] != CORE:
        return "other"
    levels = 0
    unit = []
    for part in path[1:]:
        unit.append(part)
        if part.startswith("u_"):
            if part not in SPLIT:
                levels += 1
            if levels == depth:
                break
    while unit and not unit[-1].startswith("u_"):
        unit.pop()
    return ".".join(unit) if unit else "core"


def protection_cells(netlist, entries):
    """Cells that each protection class adds: listed registers and checks with
    the logic that feeds only them, and for copies the second and third copy."""
    owned = {group: set() for group in CLASSES}
    for entry in entries:
        if entry.group not in owned:
            raise ValueError("line %d: class %s has no column" % (entry.line, entry.group))
        if entry.kind == "copy":
            start = []
            for pattern in entry.copies()[1:]:
                start += netlist.registers(seu_check.pattern_regex(pattern + "*"))
        elif entry.kind in ("check", "net"):
            regex = seu_check.pattern_regex(entry.pattern)
            start = [netlist.driver[net] for net in netlist.nets(regex)]
        else:
            start = netlist.registers(seu_check.pattern_regex(entry.pattern + "*"))
        owned[entry.group] |= netlist.exclusive_cone(start)
    return owned


def summary(netlist_path):
    """Run time and slack that the synthesis script left beside the netlist."""
    values = {}
    path = os.path.join(os.path.dirname(netlist_path), "summary.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 2:
                    values[fields[0]] = fields[1]
    return values


def unit_table(name, netlist, entries, macro_prefix, depth):
    owned = protection_cells(netlist, entries)
    columns = ("cells", "standard", "flops", "macros") + CLASSES
    rows = {}
    for cell, kind in netlist.kind.items():
        row = rows.setdefault(unit_of(cell, depth), dict.fromkeys(columns, 0.0))
        area = netlist.area(cell)
        row["cells"] += 1
        if kind.startswith(macro_prefix):
            row["macros"] += area
            continue
        row["standard"] += area
        if netlist.is_register(cell):
            row["flops"] += area
        for group in CLASSES:
            if cell in owned[group]:
                row[group] += area

    print()
    print("%s build, area by unit in um2; flops and the protection classes are part of"
          " the standard cells" % name)
    print("%-32s %7s %12s %12s %12s" % ("unit", "cells", "std cells", "flops", "macros")
          + "".join(" %12s" % group for group in CLASSES))
    sums = dict.fromkeys(columns, 0.0)
    order = sorted(rows, key=lambda unit: (unit in ("core", "other"), unit))
    for unit in order:
        row = rows[unit]
        print("%-32s %7d %12.1f %12.1f %12.1f" % (unit, row["cells"], row["standard"],
                                                  row["flops"], row["macros"])
              + "".join(" %12.1f" % row[group] for group in CLASSES))
        for key in columns:
            sums[key] += row[key]
    print("%-32s %7d %12.1f %12.1f %12.1f" % ("all", sums["cells"], sums["standard"],
                                              sums["flops"], sums["macros"])
          + "".join(" %12.1f" % sums[group] for group in CLASSES))
    protection = sum(sums[group] for group in CLASSES)
    print("protection %.1f um2, %.2f %% of the standard cells"
          % (protection, 100.0 * protection / sums["standard"]))
    return sums


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--macro-prefix", default="RM_")
    parser.add_argument("--limit", type=float, required=True)
    parser.add_argument("--keep-list", required=True)
    parser.add_argument("--depth", type=int, default=1,
                        help="levels of instances below the core that make a row")
    parser.add_argument("small")
    parser.add_argument("large")
    args = parser.parse_args()

    cells = seu_check.liberty_cells(args.lib)
    all_entries = seu_check.read_list(args.keep_list)
    standard = {}
    for name, path in (("small", args.small), ("large", args.large)):
        try:
            netlist = seu_check.Netlist(path, cells)
        except seu_check.NetlistError as error:
            print(error)
            return 1
        if netlist.unknown or not netlist.kind:
            print("%s: %d cells, cell types without an area: %s"
                  % (path, len(netlist.kind), sorted(netlist.unknown)))
            return 1
        total_standard = 0.0
        total_macro = 0.0
        for cell, kind in netlist.kind.items():
            if kind.startswith(args.macro_prefix):
                total_macro += netlist.area(cell)
            else:
                total_standard += netlist.area(cell)
        entries = [entry for entry in all_entries if entry.build in ("both", name)]
        sums = unit_table(name, netlist, entries, args.macro_prefix, args.depth)
        if abs(sums["standard"] - total_standard) > 0.01 or abs(sums["macros"] - total_macro) > 0.01 \
                or sums["cells"] != len(netlist.kind):
            print("%s: the units add up to %.1f um2 of standard cells and %.1f um2 of macros,"
                  " not %.1f and %.1f" % (name, sums["standard"], sums["macros"],
                                          total_standard, total_macro))
            return 1
        run = summary(path)
        print("%s: %d cells, standard cells %.1f um2, macros %.1f um2, slack %s ns,"
              " synthesis %s s" % (name, len(netlist.kind), total_standard, total_macro,
                                   run.get("slack_ns", "unknown"), run.get("seconds", "unknown")))
        standard[name] = total_standard
    ratio = standard["large"] / standard["small"]
    print()
    print("standard-cell area ratio large/small %.3f (limit %.2f)" % (ratio, args.limit))
    return 0 if ratio < args.limit else 1


if __name__ == "__main__":
    sys.exit(main())
