#!/usr/bin/env python3
"""Standard-cell and macro area of flat netlists, from the Liberty cell areas."""

import argparse
import re
import sys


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--macro-prefix", default="RM_")
    parser.add_argument("--limit", type=float, required=True)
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
    ratio = results["large"] / results["small"]
    print("standard-cell area ratio large/small %.3f (limit %.2f)" % (ratio, args.limit))
    return 0 if ratio < args.limit else 1


if __name__ == "__main__":
    sys.exit(main())
