#!/usr/bin/env python3
"""Check that a flat netlist holds every register copy and legal-value check of seu_keep.txt."""

import argparse
import re
import sys

KINDS = ("copy", "check", "net", "reg")
BUILDS = ("both", "large", "small")


class Entry:
    def __init__(self, kind, group, build, pattern, line, shared=None):
        self.kind = kind
        self.group = group
        self.build = build
        self.pattern = pattern
        self.line = line
        self.shared = shared

    def copies(self):
        """The three copy patterns of a copy entry, from its {a,b,c} part."""
        found = re.search(r"\{([^{}]*)\}", self.pattern)
        names = found.group(1).split(",") if found else []
        if len(names) != 3:
            return None
        head = self.pattern[:found.start()]
        tail = self.pattern[found.end():]
        return [head + name + tail for name in names]


def read_list(path):
    entries = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) not in (4, 5) or fields[0] not in KINDS or fields[2] not in BUILDS or \
                    (len(fields) == 5 and fields[0] != "copy"):
                raise ValueError("%s:%d: expected 'kind class build pattern [next]', got '%s'"
                                 % (path, number, text))
            entry = Entry(fields[0], fields[1], fields[2], fields[3], number,
                          fields[4] if len(fields) == 5 else None)
            if entry.kind == "copy" and entry.copies() is None:
                raise ValueError("%s:%d: a copy entry names its three copies as {a,b,c}"
                                 % (path, number))
            entries.append(entry)
    return entries


def pattern_regex(pattern):
    """Only * is a wildcard; brackets and dots are literal, as in instance names."""
    return re.compile("^" + ".*".join(re.escape(part) for part in pattern.split("*")) + "$")


def liberty_cells(paths):
    """Area, pin directions and kind of every cell of the Liberty files."""
    cells = {}
    for path in paths:
        cell = None
        pin = None
        with open(path) as handle:
            for line in handle:
                found = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if found:
                    cell = found.group(1)
                    if cell not in cells:
                        cells[cell] = {"area": 0.0, "outputs": set(), "register": False,
                                       "tie": False}
                    pin = None
                    continue
                if cell is None:
                    continue
                found = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if found and pin is None:
                    cells[cell]["area"] = float(found.group(1))
                    continue
                found = re.match(r"\s*pin\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if found:
                    pin = found.group(1)
                    continue
                if pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    cells[cell]["outputs"].add(pin)
                if re.match(r"\s*(ff|latch|ff_bank|statetable)\s*\(", line):
                    cells[cell]["register"] = True
                if re.match(r"\s*cell_footprint\s*:\s*\"?tie", line):
                    cells[cell]["tie"] = True
    return cells


class Netlist:
    """Cells of a flat gate netlist: kind, name and the nets on each pin."""

    def __init__(self, path, cells):
        self.kind = {}
        self.pins = {}
        self.unknown = set()
        self.ports = set()
        self.cells = cells
        header = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
        connection = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()]*?)\s*\)")
        keywords = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}
        current = None
        with open(path) as handle:
            for line in handle:
                found = re.match(r"^\s*(input|output|inout)\s+(\[[^\]]*\]\s*)?(\\\S+|\w+)", line)
                if found:
                    self.ports.add(clean(found.group(3)))
                    continue
                if current is None:
                    found = header.match(line)
                    if found and found.group(1) not in keywords:
                        current = clean(found.group(2))
                        kind = found.group(1)
                        if kind not in cells:
                            self.unknown.add(kind)
                        self.kind[current] = kind
                        self.pins[current] = {}
                    continue
                for pin, net in connection.findall(line):
                    self.pins[current][pin] = clean(net)
                if line.strip().startswith(");"):
                    current = None
        self.driver = {}
        self.loads = {}
        for name, kind in self.kind.items():
            outputs = cells.get(kind, {}).get("outputs", set())
            for pin, net in self.pins[name].items():
                if pin in outputs:
                    self.driver[net] = name
                else:
                    self.loads.setdefault(net, []).append(name)

    def is_register(self, name):
        return self.cells.get(self.kind[name], {}).get("register", False)

    def area(self, name):
        return self.cells.get(self.kind[name], {}).get("area", 0.0)

    def registers(self, regex):
        return [name for name in self.kind if self.is_register(name) and regex.match(name)]

    def outputs_of(self, name):
        outputs = self.cells.get(self.kind[name], {}).get("outputs", set())
        return [net for pin, net in self.pins[name].items() if pin in outputs]

    def inputs_of(self, name):
        outputs = self.cells.get(self.kind[name], {}).get("outputs", set())
        return [net for pin, net in self.pins[name].items() if pin not in outputs]

    def exclusive_cone(self, owned):
        """Logic cells whose every output feeds only cells of the owned set."""
        owned = set(owned)
        work = list(owned)
        while work:
            cell = work.pop()
            for net in self.inputs_of(cell):
                source = self.driver.get(net)
                if source is None or source in owned or self.is_register(source):
                    continue
                if any(net_out in self.ports for net_out in self.outputs_of(source)):
                    continue
                readers = [reader for net_out in self.outputs_of(source)
                           for reader in self.loads.get(net_out, [])]
                if readers and all(reader in owned for reader in readers):
                    owned.add(source)
                    work.append(source)
        return owned


def clean(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def register_bit(name):
    """The register bit a flop holds, without the cell tag that synthesis appends."""
    return name.split("$", 1)[0]


def check_entry(netlist, entry):
    """Problems of one entry in one netlist, as text lines."""
    if entry.kind == "copy":
        bits = []
        for pattern in entry.copies():
            regex = pattern_regex(pattern + "*")
            bits.append({register_bit(name)[len(pattern.split("*")[0]):]
                         for name in netlist.registers(regex)})
        if not bits[0]:
            return ["line %d: no flop of %s" % (entry.line, entry.pattern)]
        problems = []
        for index in (1, 2):
            if len(bits[index]) != len(bits[0]):
                problems.append("line %d: %s has %d, %d and %d flops in its three copies"
                                % (entry.line, entry.pattern, len(bits[0]), len(bits[1]),
                                   len(bits[2])))
                break
        return problems
    if entry.kind in ("check", "net"):
        regex = pattern_regex(entry.pattern)
        nets = [net for net in netlist.driver if regex.match(net)]
        if not nets:
            return ["line %d: no net %s" % (entry.line, entry.pattern)]
        problems = []
        for net in nets:
            source = netlist.driver[net]
            if netlist.cells[netlist.kind[source]]["tie"]:
                problems.append("line %d: net %s is tied to a constant" % (entry.line, net))
            elif not netlist.loads.get(net):
                problems.append("line %d: net %s is read by nothing" % (entry.line, net))
        return problems
    regex = pattern_regex(entry.pattern + "*")
    if not netlist.registers(regex):
        return ["line %d: no flop of %s" % (entry.line, entry.pattern)]
    return []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", choices=("large", "small"), required=True)
    parser.add_argument("netlist")
    args = parser.parse_args()

    entries = [entry for entry in read_list(args.list) if entry.build in ("both", args.build)]
    if not entries:
        print("%s: no entries for the %s build" % (args.list, args.build))
        return 1
    netlist = Netlist(args.netlist, liberty_cells(args.lib))
    if not netlist.kind or netlist.unknown:
        print("%s: %d cells, cell types without a Liberty model: %s"
              % (args.netlist, len(netlist.kind), sorted(netlist.unknown)))
        return 1
    problems = []
    counts = {kind: 0 for kind in KINDS}
    for entry in entries:
        found = check_entry(netlist, entry)
        problems.extend(found)
        if not found:
            counts[entry.kind] += 1
    for line in problems:
        print("%s: %s" % (args.netlist, line))
    print("%s build: %s present" % (args.build, ", ".join(
        "%d of %d %s entries" % (counts[kind], sum(e.kind == kind for e in entries), kind)
        for kind in KINDS)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
