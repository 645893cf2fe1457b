#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs)."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list, tried in a seeded order on each drawn line.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("band_to_bor", r"(?<![&])&(?![&])", "|"),
    ("bor_to_band", r"(?<![|])\|(?![|])", "&"),
    ("xor_to_xnor", r"\^(?!~)", "~^"),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|state|_valid|_ready|_req|_grant|_ack|_done|_busy|_lock|_en\b|==|!=|&&|\|\|"
)


def unit_of(path, units=None):
    name = os.path.basename(path)[:-2]
    if units:
        matches = [unit for unit in units if name == unit or name.startswith(unit + "_")]
        if matches:
            return max(matches, key=len)
    return name


def random_source(seed):
    path = os.path.join(ROOT, "build", "mutants", "random-source.bin")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    rng = random.Random(seed)
    with open(path, "wb") as handle:
        handle.write(bytes(rng.getrandbits(8) for _ in range(1 << 20)))
    return path


def range_spans(code):
    """Spans of part-selects such as [W-1:0], which hold widths, not logic."""
    return [(m.start(), m.end()) for m in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", code)]


def valid_matches(code, pattern):
    spans = range_spans(code)
    return [m for m in re.finditer(pattern, code)
            if not any(start <= m.start() < end for start, end in spans)]


SKIP_START = re.compile(
    r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|function|task|for\b|"
    r"end|begin|else\s*$|case|default|`|\$|//)")


def candidate_lines(files):
    control, data = [], []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        in_header = True
        reset_indent = None
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            indent = len(text) - len(text.lstrip())
            if in_header:
                if stripped.startswith(");"):
                    in_header = False
                continue

            # reset branches only load reset values
            if reset_indent is not None:
                if indent <= reset_indent and stripped.startswith("end"):
                    reset_indent = None
                continue
            if re.match(r"^if \(!rst_n\)", stripped):
                reset_indent = indent
                continue

            if not stripped or SKIP_START.match(stripped):
                continue
            code = stripped.split("//")[0]
            if not any(valid_matches(code, pattern) for _, pattern, _ in OPERATORS):
                continue
            entry = (path, number, text)
            (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def mutate_line(text, rng):
    code, sep, comment = text.partition("//")
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        matches = valid_matches(code, pattern)
        if not matches:
            continue
        hit = matches[rng.randrange(len(matches))]
        new_code = code[:hit.start()] + replacement + code[hit.end():]
        return name, new_code + sep + comment
    return None, None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is one fault applied to a copy of the RTL.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row[key] for key in FIELDS})


def load_test_map():
    mapping = {}
    with open(os.path.join(ROOT, "dv", "mutants", "unit_tests.txt")) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                unit, test = line.split()
                mapping[unit] = test
    return mapping


def cmd_draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    test_map = load_test_map()
    units = set(args.units) if args.units else set(test_map)
    files = sorted("rtl/" + name for name in os.listdir(os.path.join(ROOT, "rtl"))
                   if name.endswith(".v") and unit_of(name, test_map) in units)
    control, data = candidate_lines(files)
    control = [entry for entry in control if (entry[0], entry[1]) not in taken]
    data = [entry for entry in data if (entry[0], entry[1]) not in taken]

    # shuf draws the lines once, from a fixed seed
    def draw(entries, count, tag):
        listing = "\n".join("%s:%d" % (path, number) for path, number, _ in entries) + "\n"
        seed_file = random_source(args.seed)
        picked = subprocess.run(
            ["shuf", "-n", str(count), "--random-source=" + seed_file],
            input=listing, capture_output=True, text=True, check=True).stdout.split()
        lookup = {"%s:%d" % (path, number): text for path, number, text in entries}
        return [(item.rsplit(":", 1)[0], int(item.rsplit(":", 1)[1]), lookup[item], tag)
                for item in picked]

    chosen = draw(control, args.control, "control") + draw(data, args.data, "data")
    rng = random.Random(args.seed)
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for path, number, text, kind in chosen:
        operator, new = mutate_line(text, rng)
        if operator is None:
            continue
        rows.append({"id": "M%02d" % next_id, "file": path, "line": str(number), "kind": kind,
                     "operator": operator, "old": text.strip(), "new": new.strip(),
                     "test": test_map[unit_of(path, test_map)]})
        next_id += 1
    write_table(rows)
    print("table has %d rows" % len(rows))


def run_one(row, args):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for name in os.listdir(ROOT):
        if name in ("build", ".git"):
            continue
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, name))
        else:
            shutil.copy(source, work)
    if not row["file"]:
        return run_test(work, row, args)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")

    # a line that moved is found by its text, nearest to where it was drawn
    drawn = int(row["line"])
    places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return "line-gone"
    number = min(places, key=lambda place: abs(place - drawn))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return run_test(work, row, args)


def run_test(work, row, args):
    test_dir = os.path.join(work, "dv", "tests", row["test"])
    build = subprocess.run(args.build_cmd.format(test=row["test"], dir=test_dir).split(),
                           cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return "no-build"
    # The log goes to a file, because a fault can make a test print without end.
    log_path = os.path.join(work, "sim.log")
    try:
        with open(log_path, "w") as log:
            sim = subprocess.run(args.sim_cmd.format(test=row["test"], dir=test_dir).split(),
                                 cwd=work, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(log_path, errors="replace") as log:
        passed = sim.returncode == 0 and any(line.strip() == "TEST PASSED" for line in log)
    return "survived" if passed else "killed"


def test_times(paths):
    """Seconds of each test in earlier runs of make test; later files win."""
    times = {}
    for path in paths:
        path = os.path.join(ROOT, path)
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    times[fields[1]] = float(fields[0])
    return times


def cmd_run(args):
    rows = read_table()
    if not rows:
        print("mutant table is empty")
        return 1
    waived = {}
    waiver_path = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
    if os.path.exists(waiver_path):
        for line in open(waiver_path):
            if line.strip() and not line.startswith("#"):
                ident, reason = line.strip().split(None, 1)
                waived[ident] = reason
    equivalent = set()
    equivalent_path = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")
    if os.path.exists(equivalent_path):
        for line in open(equivalent_path):
            if line.strip() and not line.startswith("#"):
                equivalent.add(line.split()[0])
    test_map = load_test_map()
    active = [row for row in rows
              if not args.units or unit_of(row["file"], test_map) in args.units]
    # Every test must pass on the RTL as it is before its faults mean anything.
    # Its faults run beside that clean run, longest tests first, and count only
    # if the clean run passes.
    tests = sorted({row["test"] for row in active})
    cleans = {test: {"id": "clean_" + test, "file": "", "line": "0", "old": "", "new": "",
                     "test": test} for test in tests}
    times = test_times(args.times)
    tests.sort(key=lambda test: -times.get(test, float("inf")))
    order = []
    for test in tests:
        order.append(cleans[test])
        order += [row for row in active if row["test"] == test]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [(row, pool.submit(run_one, row, args)) for row in order]
        results = {row["id"]: future.result() for row, future in futures}
    baseline = {test: results[cleans[test]["id"]] for test in tests}
    outcome = {row["id"]: results[row["id"]] for row in active
               if baseline[row["test"]] == "survived"}
    failures = 0
    print("%-5s %-28s %-8s %-14s %s" % ("id", "file", "kind", "result", "test"))
    for row in active:
        result = outcome.get(row["id"], "test-fails")
        if result == "survived" and row["id"] in equivalent:
            result = "equivalent"
        if result == "survived" and row["id"] in waived:
            result = "waived"
        if result in ("survived", "timeout", "no-build", "line-gone", "test-fails"):
            failures += 1
        print("%-5s %-28s %-8s %-14s %s" % (row["id"], "%s:%s" % (row["file"], row["line"]),
                                            row["kind"], result, row["test"]))
    print("%d of %d mutants not killed" % (failures, len(active)))
    return 1 if failures else 0


def cmd_prove(args):
    rows = {row["id"]: row for row in read_table()}
    status = 0
    for ident in args.ids:
        row = rows[ident]
        work = os.path.join(ROOT, "build", "mutants", "prove_" + ident)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.read().split("\n")
        drawn = int(row["line"])
        places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not places:
            print("%s: line gone" % ident)
            status = 1
            continue
        index = min(places, key=lambda place: abs(place + 1 - drawn))
        gate = list(lines)
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        gate[index] = indent + row["new"]
        with open(os.path.join(work, "gold.v"), "w") as handle:
            handle.write("\n".join(lines))
        with open(os.path.join(work, "gate.v"), "w") as handle:
            handle.write("\n".join(gate))
        top = os.path.basename(row["file"])[:-2]
        include = os.path.join(ROOT, "rtl", "include")
        # the other modules are read as black boxes, compared at their pins
        others = " ".join(os.path.join(ROOT, "rtl", name)
                          for name in sorted(os.listdir(os.path.join(ROOT, "rtl")))
                          if name.endswith(".v") and "rtl/" + name != row["file"])
        boxes = "read_verilog -I%s -lib %s\n" % (include, others)
        with open(os.path.join(work, "proof.eqy"), "w") as handle:
            handle.write("[gold]\n%sread_verilog -I%s gold.v\nprep -top %s\n\n"
                         "[gate]\n%sread_verilog -I%s gate.v\nprep -top %s\n\n"
                         "[strategy simple]\nuse sat\ndepth 1\n"
                         % (boxes, include, top, boxes, include, top))
        command = args.prove_cmd.format(job="proof.eqy")
        done = subprocess.run(command.split(), cwd=work, capture_output=True, text=True)
        proved = done.returncode == 0 and "Successfully proved designs equivalent" in done.stdout
        print("%s: %s" % (ident, "proved equivalent" if proved else "not proved"))
        status |= 0 if proved else 1
    return status


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--control", type=int, default=15)
    draw.add_argument("--data", type=int, default=15)
    draw.add_argument("--seed", type=int, default=7)
    draw.add_argument("units", nargs="*")
    run = sub.add_parser("run")
    run.add_argument("--build-cmd", required=True)
    run.add_argument("--sim-cmd", required=True)
    run.add_argument("--timeout", type=int, default=600)
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--times", nargs="*", default=["dv/test_times.txt", "build/make/test_times.txt"],
                     help="files of test times, for the order")
    run.add_argument("units", nargs="*")
    prove = sub.add_parser("prove")
    prove.add_argument("--prove-cmd", required=True)
    prove.add_argument("ids", nargs="+")
    args = parser.parse_args()
    if args.command == "prove":
        return cmd_prove(args)
    return cmd_draw(args) if args.command == "draw" else cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
