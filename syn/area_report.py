#!/usr/bin/env python3
"""Standard-cell and macro area of flat netlists, from the Liberty cell areas."""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import seu_check  # noqa: E402

CLASSES = ("parity", "triplication", "check", "drain", "crc")


def liberty_areas(paths):
    areas = {}
    for path in paths:
        cell = None
        with open(path) as handle:
            for line in handle:
                found = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if found:
                    cell = found.group(1)
                    continue
                found = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if found and cell and cell not in areas:
                    areas[cell] = float(found.group(1))
    return areas


def netlist_area(path, areas, macro_prefix):
    cells = 0
    standard = 0.0
    macro = 0.0
    unknown = set()
    instance = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
    keywords = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}
    with open(path) as handle:
        for line in handle:
            found = instance.match(line)
            if not found or found.group(1) in keywords:
                continue
            kind = found.group(1)
            if kind not in areas:
                unknown.add(kind)
                continue
            cells += 1
            if kind.startswith(macro_prefix):
                macro += areas[kind]
            else:
                standard += areas[kind]
    return cells, standard, macro, unknown


def unit_of(name):
    """The unit a cell belongs to, from its instance name below the core."""
    parts = name.split(".")
    if len(parts) < 3 or parts[0] != "u_core":
        return "top"
    if parts[1].startswith("g_ch[") and len(parts) > 3:
        return parts[1] + "." + parts[2]
    return parts[1]


def unit_labels(netlist, macro_prefix):
    """Unit of every cell. Registers and macros take it from their names, and
    logic from the registers, macros and ports that read it, or "shared"
    where it feeds several units."""
    labels = {}
    for name, kind in netlist.kind.items():
        if netlist.is_register(name) or kind.startswith(macro_prefix):
            labels[name] = {unit_of(name)}
    for start in netlist.kind:
        if start in labels:
            continue
        stack = [start]
        open_cells = {start}
        while stack:
            cell = stack[-1]
            outputs = netlist.outputs_of(cell)
            readers = [reader for net in outputs for reader in netlist.loads.get(net, [])]
            todo = [reader for reader in readers
                    if reader not in labels and reader not in open_cells]
            if todo:
                stack.extend(todo)
                open_cells.update(todo)
                continue
            found = set()
            for reader in readers:
                found |= labels.get(reader, set())
            if any(net in netlist.ports for net in outputs):
                found.add("top")
            labels[cell] = found or {"top"}
            stack.pop()
            open_cells.discard(cell)
    return {name: (next(iter(found)) if len(found) == 1 else "shared")
            for name, found in labels.items()}


def protection_cells(netlist, entries):
    """Cells that each protection class adds, with the unit that the entry
    names: listed registers and checks with the logic that feeds only them,
    and for copies the second and third copy."""
    owned = {group: {} for group in CLASSES}
    for entry in entries:
        if entry.group not in owned:
            raise ValueError("line %d: class %s has no column" % (entry.line, entry.group))
        if entry.kind == "copy":
            start = []
            for pattern in entry.copies()[1:]:
                start += netlist.registers(seu_check.pattern_regex(pattern + "*"))
        elif entry.kind in ("check", "net"):
            regex = seu_check.pattern_regex(entry.pattern)
            start = [netlist.driver[net] for net in netlist.driver if regex.match(net)]
        else:
            start = netlist.registers(seu_check.pattern_regex(entry.pattern + "*"))
        for cell in netlist.exclusive_cone(start):
            owned[entry.group][cell] = unit_of(cell if netlist.is_register(cell) else entry.pattern)
    return owned


def unit_table(name, netlist, entries, macro_prefix):
    labels = unit_labels(netlist, macro_prefix)
    owned = protection_cells(netlist, entries)
    # protection logic counts in the unit that its entry names
    for group in CLASSES:
        labels.update(owned[group])
    rows = {}
    for cell in netlist.kind:
        row = rows.setdefault(labels[cell], {"total": 0.0, **{group: 0.0 for group in CLASSES}})
        row["total"] += netlist.area(cell)
    for group in CLASSES:
        for cell, unit in owned[group].items():
            rows[unit][group] += netlist.area(cell)
    print("%s build, area of standard cells and macros by unit in um2; the protection"
          " columns are part of the total" % name)
    header = "%-24s %12s" % ("unit", "total") + "".join(" %12s" % group for group in CLASSES)
    print(header)
    sums = {"total": 0.0, **{group: 0.0 for group in CLASSES}}
    for unit in sorted(rows):
        row = rows[unit]
        print("%-24s %12.1f" % (unit, row["total"])
              + "".join(" %12.1f" % row[group] for group in CLASSES))
        for key in sums:
            sums[key] += row[key]
    print("%-24s %12.1f" % ("all", sums["total"])
          + "".join(" %12.1f" % sums[group] for group in CLASSES))
    protection = sum(sums[group] for group in CLASSES)
    print("protection %.1f um2, %.2f %% of the total" % (protection, 100.0 * protection / sums["total"]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--macro-prefix", default="RM_")
    parser.add_argument("--limit", type=float, required=True)
    parser.add_argument("--keep-list", required=True)
    parser.add_argument("small")
    parser.add_argument("large")
    args = parser.parse_args()

    areas = liberty_areas(args.lib)
    results = {}
    for name, path in (("small", args.small), ("large", args.large)):
        cells, standard, macro, unknown = netlist_area(path, areas, args.macro_prefix)
        if unknown or cells == 0:
            print("%s: %d cells, cell types without an area: %s" % (name, cells, sorted(unknown)))
            return 1
        results[name] = standard
        print("%-6s %7d cells  standard cells %12.1f um2  macros %12.1f um2"
              % (name, cells, standard, macro))
    cells = seu_check.liberty_cells(args.lib)
    all_entries = seu_check.read_list(args.keep_list)
    for name, path in (("small", args.small), ("large", args.large)):
        entries = [entry for entry in all_entries if entry.build in ("both", name)]
        unit_table(name, seu_check.Netlist(path, cells), entries, args.macro_prefix)
    ratio = results["large"] / results["small"]
    print("standard-cell area ratio large/small %.3f (limit %.2f)" % (ratio, args.limit))
    return 0 if ratio < args.limit else 1


if __name__ == "__main__":
    sys.exit(main())
