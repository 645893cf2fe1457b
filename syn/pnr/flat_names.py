#!/usr/bin/env python3
"""Rewrite a routed netlist in the form that syn/seu_check.py reads.

The router writes one flat module, names each cell and net by its path with
slashes, and puts the first pin of a cell on the cell's own line. The copy
gets the paths with dots and every pin on a line of its own, so that the
names of the keep list find the register copies and check nets.
"""

import re
import sys

ESCAPED = re.compile(r"\\(\S+)(?=\s)")
CELL_LINE = re.compile(r"^(\s*\S+\s+\S+\s*\()\s*(\..*)$")
LAST_PIN = re.compile(r"^(\s*\..*\))\);\s*$")


def dotted(match):
    return "\\" + match.group(1).replace("/", ".")


def write_pin(target, line):
    found = LAST_PIN.match(line)
    if found:
        target.write(found.group(1) + "\n);\n")
    else:
        target.write(line)


def balance(text):
    text = ESCAPED.sub("", text)
    return text.count("(") - text.count(")")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: flat_names.py ROUTED.v OUT.v")
    pending = ""
    with open(sys.argv[1]) as source, open(sys.argv[2], "w") as target:
        for line in source:
            line = ESCAPED.sub(dotted, line)

            # a bus connection over several lines becomes one line
            if pending:
                pending = pending.rstrip("\n") + " " + line.strip() + "\n"
                if balance(pending) > 0:
                    continue
                line, pending = pending, ""
            elif line.lstrip().startswith(".") and balance(line) > 0:
                pending = line
                continue

            found = CELL_LINE.match(line)
            if found and not line.lstrip().startswith("module"):
                target.write(found.group(1) + "\n")
                pin = "    " + found.group(2) + "\n"
                if balance(pin) > 0:
                    pending = pin
                    continue
                write_pin(target, pin)
            else:
                write_pin(target, line)
        if pending:
            sys.exit("%s ends inside a connection" % sys.argv[1])


if __name__ == "__main__":
    main()
