#!/usr/bin/env python3
"""Line, branch and cover point figures of the RTL from merged coverage data."""

import argparse
import collections
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
KINDS = ("line", "branch", "cover")


class ReportError(Exception):
    pass


def read_points(path):
    """Every point of the data file as (fields, count)."""
    if not os.path.exists(path):
        raise ReportError("no coverage data: %s" % path)
    points = []
    with open(path, errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ReportError("%s: not a coverage data file" % path)
        for number, line in enumerate(handle, 2):
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise ReportError("%s:%d: line not understood" % (path, number))
            fields = dict(FIELD.findall(match.group(1)))
            if "page" not in fields:
                raise ReportError("%s:%d: point without a page" % (path, number))
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError("%s holds no points" % path)
    return points


def rtl_file(path):
    """The RTL file a point lies in, as rtl/NAME, or None for testbench code."""
    parts = os.path.normpath(path).split(os.sep)
    if len(parts) >= 2 and parts[-2] == "rtl" and os.path.exists(os.path.join(ROOT, "rtl", parts[-1])):
        return "rtl/" + parts[-1]
    return None


def span(text):
    """Source lines of a point's S field, e.g. 54,57-63."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Entries of FILE KIND /PATTERN/ REASON; a cover entry names the point instead of a file."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+)\s+(\S+)\s+/(.+?)/\s+(\S.*)$", text)
            if not match or match.group(2) not in KINDS:
                raise ReportError("%s:%d: expected FILE KIND /PATTERN/ REASON" % (path, number))
            entries.append({"where": "%s:%d" % (path, number), "file": match.group(1), "kind": match.group(2),
                            "pattern": re.compile(match.group(3)), "reason": match.group(4)})
    return entries


def resolve(entries):
    """Source line of each line or branch entry, found by its pattern in the present file."""
    for entry in entries:
        if entry["kind"] == "cover":
            continue
        path = os.path.join(ROOT, entry["file"])
        if not os.path.exists(path):
            raise ReportError("%s: no file %s" % (entry["where"], entry["file"]))
        with open(path) as handle:
            hits = [number for number, line in enumerate(handle, 1) if entry["pattern"].search(line)]
        if len(hits) != 1:
            raise ReportError("%s: pattern matches %d lines of %s, expected exactly 1" %
                              (entry["where"], len(hits), entry["file"]))
        entry["line"] = hits[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--covers", default="", help="file of every cover point the covergroups must hold")
    parser.add_argument("--line-limit", type=float, default=90.0)
    parser.add_argument("--branch-limit", type=float, default=90.0)
    parser.add_argument("--target", default="coverage")
    parser.add_argument("--missed", default="", help="write the points not hit to this file")
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        entries = read_exclusions(os.path.join(ROOT, args.exclusions))
        resolve(entries)
    except (ReportError, OSError, re.error) as error:
        print("coverage report: %s" % error)
        return 1

    # Sum every instance of a point, in every build and test.
    code = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for fields, count in points:
        page = fields["page"]
        if page.startswith("v_line/") or page.startswith("v_branch/"):
            name = rtl_file(fields.get("f", ""))
            if name is None:
                continue
            kind = "line" if page.startswith("v_line/") else "branch"
            key = (kind, name, int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("o", ""),
                   fields.get("S", fields.get("l", "")))
            code[key] += count
        elif page.startswith("v_covergroup/"):
            if "h" not in fields:
                raise_error = "%s: covergroup point without a name" % args.data
                print("coverage report: %s" % raise_error)
                return 1
            user[fields["h"]] += count

    excluded = collections.Counter()
    kept = {}
    for key, count in code.items():
        kind, name, line = key[0], key[1], key[2]
        entry = next((e for e in entries if e["kind"] == kind and e["file"] == name and e["line"] == line), None)
        if entry is None:
            kept[key] = count
        else:
            excluded[entry["where"]] += 1
    status = 0
    for entry in entries:
        if entry["kind"] != "cover" and not excluded[entry["where"]]:
            print("%s: %s line %d holds no %s point" % (entry["where"], entry["file"], entry["line"], entry["kind"]))
            status = 1

    if not any(key[0] == "line" for key in kept) or not any(key[0] == "branch" for key in kept):
        print("coverage report: no line or no branch points of the RTL in %s" % args.data)
        return 1

    # A line counts as covered when every line point attached to it was hit.
    lines = collections.defaultdict(lambda: True)
    for key, count in kept.items():
        if key[0] == "line":
            for number in span(key[5]):
                lines[(key[1], number)] &= count > 0
    line_hit = sum(1 for value in lines.values() if value)
    branches = [count for key, count in kept.items() if key[0] == "branch"]
    branch_hit = sum(1 for count in branches if count > 0)
    line_pct = 100.0 * line_hit / len(lines)
    branch_pct = 100.0 * branch_hit / len(branches)

    print("make %s: RTL lines %d of %d = %.2f %% (required %.0f %%)" %
          (args.target, line_hit, len(lines), line_pct, args.line_limit))
    print("make %s: RTL branches %d of %d = %.2f %% (required %.0f %%)" %
          (args.target, branch_hit, len(branches), branch_pct, args.branch_limit))
    print("make %s: %d points excluded by %d entries of %s" %
          (args.target, sum(excluded.values()), len([e for e in entries if e["kind"] != "cover"]),
           args.exclusions))
    if line_pct < args.line_limit or branch_pct < args.branch_limit:
        print("make %s: line or branch figure below the requirement" % args.target)
        status = 1

    # per file
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), value in lines.items():
        per_file[name][0] += value
        per_file[name][1] += 1
    for key, count in kept.items():
        if key[0] == "branch":
            per_file[key[1]][2] += count > 0
            per_file[key[1]][3] += 1

    missed = []
    for key, count in sorted(kept.items()):
        if count == 0:
            missed.append("%s:%d %s %s" % (key[1], key[2], key[0], key[4]))

    if args.covers:
        status |= report_covers(args, user, entries, missed)

    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("%-28s %8s %8s\n" % ("file", "lines", "branches"))
            for name in sorted(per_file):
                hit, total, bhit, btotal = per_file[name]
                handle.write("%-28s %7.1f%% %7.1f%%\n" % (name, 100.0 * hit / total if total else 100.0,
                                                         100.0 * bhit / btotal if btotal else 100.0))
            handle.write("\n" + "\n".join(missed) + "\n")
    return status


def report_covers(args, user, entries, missed):
    """Every bin of the listed cover points must be read from the data and hit, or be waived with a reason."""
    status = 0
    try:
        with open(os.path.join(ROOT, args.covers)) as handle:
            wanted = [line.split("#", 1)[0].strip() for line in handle]
    except OSError as error:
        print("coverage report: %s" % error)
        return 1
    wanted = [name for name in wanted if name]
    waivers = [e for e in entries if e["kind"] == "cover"]
    used = set()
    hit = 0
    waived = 0
    total = 0
    for group in wanted:
        bins = sorted(name for name in user if name.startswith(group + "."))
        if not bins:
            print("make %s: cover point %s not found in the data" % (args.target, group))
            status = 1
            continue
        for name in bins:
            total += 1
            waiver = next((e for e in waivers if e["pattern"].search(name)), None)
            if user[name] > 0:
                hit += 1
            elif waiver is not None:
                waived += 1
                used.add(waiver["where"])
                missed.append("%s cover, listed: %s" % (name, waiver["reason"]))
            else:
                print("make %s: cover bin %s not hit" % (args.target, name))
                missed.append("%s cover" % name)
                status = 1
    for entry in waivers:
        if entry["where"] not in used:
            print("%s: note, names no cover bin that was missed" % entry["where"])
    print("make %s: cover bins %d of %d hit, %d not hit and listed with a reason, in %d cover points" %
          (args.target, hit, total, waived, len(wanted)))
    return status


if __name__ == "__main__":
    sys.exit(main())
