#!/usr/bin/env python3
"""Check that a netlist holds every register copy and legal-value check of seu_keep.txt."""

import argparse
import re
import sys

KINDS = ("copy", "check", "net", "reg")
BUILDS = ("both", "large", "small")


class Entry:
    def __init__(self, kind, group, build, pattern, line):
        self.kind = kind
        self.group = group
        self.build = build
        self.pattern = pattern
        self.line = line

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
            if len(fields) != 4 or fields[0] not in KINDS or fields[2] not in BUILDS:
                raise ValueError("%s:%d: expected 'kind class build pattern', got '%s'"
                                 % (path, number, text))
            entry = Entry(fields[0], fields[1], fields[2], fields[3], number)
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
                                       "tie": False, "inputs": set(), "functions": {},
                                       "data": None}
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
                if pin and re.match(r"\s*direction\s*:\s*\"?input", line):
                    cells[cell]["inputs"].add(pin)
                found = re.match(r"\s*function\s*:\s*\"\s*\(?\s*(\w+)\s*\)?\s*\"", line)
                if pin and found:
                    cells[cell]["functions"][pin] = found.group(1)
                found = re.match(r"\s*next_state\s*:\s*\"\s*(\w+)\s*\"", line)
                if found:
                    cells[cell]["data"] = found.group(1)
                if re.match(r"\s*(ff|latch|ff_bank|statetable)\s*\(", line):
                    cells[cell]["register"] = True
                if re.match(r"\s*cell_footprint\s*:\s*\"?tie", line):
                    cells[cell]["tie"] = True
    for cell in cells.values():
        # a buffer has one output that repeats one input
        cell["buffer"] = None
        if len(cell["outputs"]) == 1:
            source = cell["functions"].get(next(iter(cell["outputs"])))
            if source in cell["inputs"]:
                cell["buffer"] = source
    return cells


class NetlistError(ValueError):
    pass


NAME = r"(?:\\\S+\s|[A-Za-z_][\w$]*)"
CONSTANT = r"[0-9]+'[bhd][0-9a-fA-FxXzZ_]+"
RANGE = r"\[\s*(-?[0-9]+)\s*:\s*(-?[0-9]+)\s*\]"
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:%s\s*)?(%s)\s*;\s*$" % (RANGE, NAME))
HEADER = re.compile(r"^\s*(%s)\s+(%s)\s*\(\s*$" % (NAME, NAME))
CONNECTION = re.compile(r"^\s*\.(%s)\s*\(\s*(.*?)\s*\)\s*,?\s*$" % NAME)
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;\s*$")
TERM = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[\s*(-?[0-9]+)\s*\]|%s)?$" % RANGE)
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []
        self.ranges = {}
        self.instances = []
        self.assigns = []

    def port_bits(self, name):
        if name in self.ranges:
            return ["%s[%d]" % (name, index) for index in span(*self.ranges[name])]
        return [name]

    def bits(self, text, where):
        """Bit names of an expression, most significant first."""
        text = text.strip()
        if not text:
            return []
        if text.startswith("{") and text.endswith("}"):
            bits = []
            for part in text[1:-1].split(","):
                bits += self.bits(part, where)
            return bits
        if re.match("^%s$" % CONSTANT, text):
            return constant_bits(text, where)
        found = TERM.match(text)
        if not found:
            raise NetlistError("%s: cannot read '%s'" % (where, text))
        name = clean(found.group(1))
        if found.group(2) is not None:
            return ["%s[%s]" % (name, found.group(2))]
        if found.group(3) is not None:
            return ["%s[%d]" % (name, index) for index in
                    span(int(found.group(3)), int(found.group(4)))]
        if name in self.ranges:
            return ["%s[%d]" % (name, index) for index in span(*self.ranges[name])]
        return [name]


def span(left, right):
    step = -1 if left >= right else 1
    return list(range(left, right + step, step))


def constant_bits(text, where):
    width, value = text.split("'")
    base = {"b": 2, "h": 16, "d": 10}[value[0].lower()]
    digits = value[1:].replace("_", "")
    if re.search("[xXzZ]", digits):
        raise NetlistError("%s: unknown bits in '%s'" % (where, text))
    number = int(digits, base)
    return ["1'b%d" % ((number >> index) & 1) for index in reversed(range(int(width)))]


def read_modules(path):
    """Modules of a structural netlist. Every line must be one of the forms
    that such a netlist holds, else the netlist is refused, so that no cell is
    passed over unseen."""
    modules = {}
    module = None
    instance = None
    state = "outside"
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            where = "%s:%d" % (path, number)
            if state == "header":
                if text.endswith(");"):
                    state = "module"
                continue
            if state == "instance":
                found = CONNECTION.match(line)
                if found:
                    instance[2][clean(found.group(1))] = (found.group(2), where)
                    continue
                if text == ");":
                    state = "module"
                    continue
                raise NetlistError("%s: cannot read '%s'" % (where, text))
            if not text or (text.startswith("/*") and text.endswith("*/")) or text.startswith("//"):
                continue
            if state == "outside":
                found = re.match(r"^module\s+(%s)\s*\(" % NAME, text + " ")
                if found:
                    module = Module(clean(found.group(1)))
                    if module.name in modules:
                        raise NetlistError("%s: module %s appears twice" % (where, module.name))
                    modules[module.name] = module
                    state = "module" if text.endswith(");") else "header"
                    continue
                raise NetlistError("%s: cannot read '%s'" % (where, text))
            if text == "endmodule":
                state = "outside"
                continue
            found = DECLARATION.match(line)
            if found:
                name = clean(found.group(4))
                if found.group(2) is not None:
                    module.ranges[name] = (int(found.group(2)), int(found.group(3)))
                if found.group(1) != "wire":
                    module.ports.append((found.group(1), name))
                continue
            found = ASSIGN.match(line)
            if found:
                module.assigns.append((found.group(1), found.group(2), where))
                continue
            found = HEADER.match(line)
            if found and found.group(1) not in KEYWORDS:
                instance = (clean(found.group(1)), clean(found.group(2)), {}, where)
                module.instances.append(instance)
                state = "instance"
                continue
            raise NetlistError("%s: cannot read '%s'" % (where, text))
    if state != "outside":
        raise NetlistError("%s: ends inside a module" % path)
    return modules


class Netlist:
    """Library cells of a structural netlist, flat or with kept modules, under
    their full instance paths joined by dots, with the nets on each pin. A
    net that crosses module ports keeps every name that it has on the way."""

    def __init__(self, path, cells):
        self.cells = cells
        self.kind = {}
        self.pins = {}
        self.unknown = set()
        modules = read_modules(path)
        used = {kind for module in modules.values() for kind, _, _, _ in module.instances}
        tops = [name for name in modules if name not in used]
        if len(tops) != 1:
            raise NetlistError("%s: expected one top module, found %s" % (path, sorted(tops)))
        self.parent = {}
        top = modules[tops[0]]
        self.ports = set()
        for _, port in top.ports:
            for bit in top.port_bits(port):
                self.ports.add(self.find(bit))
        self.flatten(modules, top, "")
        self.names = {}
        for name in list(self.parent):
            self.names.setdefault(self.find(name), []).append(name)
        self.ports = {self.find(net) for net in self.ports}
        self.driver = {}
        self.loads = {}
        for name, kind in self.kind.items():
            outputs = cells.get(kind, {}).get("outputs", set())
            for pin, net in list(self.pins[name].items()):
                net = self.find(net)
                self.pins[name][pin] = net
                if pin_base(pin) in outputs:
                    self.driver[net] = name
                else:
                    self.loads.setdefault(net, []).append(name)

    def find(self, name):
        root = self.parent.setdefault(name, name)
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[name] != root:
            self.parent[name], name = root, self.parent[name]
        return root

    def join(self, first, second):
        first = self.find(first)
        second = self.find(second)
        if first != second:
            # named nets stand for the set before made-up ones
            if made_up(first) and not made_up(second):
                first, second = second, first
            self.parent[second] = first

    def flatten(self, modules, module, prefix):
        def net(bit):
            return bit if bit.startswith("1'b") else prefix + bit

        for lhs, rhs, where in module.assigns:
            left = module.bits(lhs, where)
            right = module.bits(rhs, where)
            if len(left) != len(right):
                raise NetlistError("%s: assign of %d bits from %d" % (where, len(left), len(right)))
            for one, other in zip(left, right):
                self.join(net(one), net(other))
        for kind, name, connections, where in module.instances:
            full = prefix + name
            if kind in modules:
                child = modules[kind]
                formal = {}
                for _, port in child.ports:
                    formal[port] = child.port_bits(port)
                for pin, (text, place) in connections.items():
                    if pin not in formal:
                        raise NetlistError("%s: module %s has no port %s" % (place, kind, pin))
                    actual = module.bits(text, place)
                    if actual and len(actual) != len(formal[pin]):
                        raise NetlistError("%s: port %s of %d bits gets %d"
                                           % (place, pin, len(formal[pin]), len(actual)))
                    for inner, outer in zip(formal[pin], actual):
                        self.join(net(outer), full + "." + inner)
                self.flatten(modules, child, full + ".")
                continue
            if full in self.kind:
                raise NetlistError("%s: cell %s appears twice" % (where, full))
            if kind not in self.cells:
                self.unknown.add(kind)
            self.kind[full] = kind
            self.pins[full] = {}
            for pin, (text, place) in connections.items():
                bits = module.bits(text, place)
                if len(bits) == 1:
                    self.pins[full][pin] = net(bits[0])
                else:
                    for index, bit in enumerate(reversed(bits)):
                        self.pins[full]["%s[%d]" % (pin, index)] = net(bit)
                for bit in bits:
                    self.find(net(bit))

    def nets(self, regex):
        """Nets with a name that the pattern matches."""
        return [net for net, names in self.names.items()
                if net in self.driver and any(regex.match(name) for name in names)]

    def data_source(self, name):
        """Net on the data pin of a flop, traced back through buffers, or None
        if the flop's next state is not one pin."""
        pin = self.cells.get(self.kind[name], {}).get("data")
        if pin is None or pin not in self.pins[name]:
            return None
        net = self.pins[name][pin]
        seen = set()
        while net in self.driver and net not in seen:
            seen.add(net)
            source = self.driver[net]
            buffer_input = self.cells.get(self.kind[source], {}).get("buffer")
            if buffer_input is None or buffer_input not in self.pins[source]:
                break
            net = self.pins[source][buffer_input]
        return net

    def is_register(self, name):
        return self.cells.get(self.kind[name], {}).get("register", False)

    def area(self, name):
        return self.cells.get(self.kind[name], {}).get("area", 0.0)

    def registers(self, regex):
        return [name for name in self.kind if self.is_register(name) and regex.match(name)]

    def outputs_of(self, name):
        outputs = self.cells.get(self.kind[name], {}).get("outputs", set())
        return [net for pin, net in self.pins[name].items() if pin_base(pin) in outputs]

    def inputs_of(self, name):
        outputs = self.cells.get(self.kind[name], {}).get("outputs", set())
        return [net for pin, net in self.pins[name].items() if pin_base(pin) not in outputs]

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


def pin_base(pin):
    return pin.split("[", 1)[0]


def made_up(name):
    return re.match(r"^_\w*[0-9]+_$", name.split(".")[-1]) is not None or name.startswith("1'b")


def clean(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def register_bit(name):
    """The register bit a flop holds, without the cell tag that synthesis appends."""
    return name.split("$", 1)[0]


def copy_key(pattern):
    """Pattern of one copy as a regular expression whose groups are its
    wildcards and the rest of the flop name, so that the three copies of one
    bit give the same groups."""
    parts = [re.escape(part) for part in pattern.split("*")]
    return re.compile("^" + "(.*?)".join(parts) + "(.*)$")


def check_entry(netlist, entry):
    """Problems of one entry in one netlist, as text lines."""
    if entry.kind == "copy":
        bits = []
        for pattern in entry.copies():
            regex = pattern_regex(pattern + "*")
            key = copy_key(pattern)
            found = {}
            for name in netlist.registers(regex):
                found[key.match(register_bit(name)).groups()] = name
            bits.append(found)
        if not bits[0]:
            return ["line %d: no flop of %s" % (entry.line, entry.pattern)]
        problems = []
        for index in (1, 2):
            if len(bits[index]) != len(bits[0]):
                problems.append("line %d: %s has %d, %d and %d flops in its three copies"
                                % (entry.line, entry.pattern, len(bits[0]), len(bits[1]),
                                   len(bits[2])))
                return problems
        # Each bit's three flops must load one net, the shared next value.
        unshared = []
        for bit in sorted(bits[0]):
            flops = [found.get(bit) for found in bits]
            if None in flops:
                problems.append("line %d: %s has no bit %s in every copy"
                                % (entry.line, entry.pattern, "".join(bit)))
                continue
            sources = {netlist.data_source(flop) for flop in flops}
            if None in sources or len(sources) != 1:
                unshared.append(bit)
        if unshared:
            problems.append("line %d: %s: the copies of %d of %d bits load different nets, first %s"
                            % (entry.line, entry.pattern, len(unshared), len(bits[0]),
                               "".join(unshared[0])))
        return problems
    if entry.kind in ("check", "net"):
        regex = pattern_regex(entry.pattern)
        nets = netlist.nets(regex)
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
