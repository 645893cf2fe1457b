#!/usr/bin/env python3
"""One line per proof run: result, engine, depth or induction, and time.

Exits 1 unless the run finished with PASS. A run that left no status, an
engine that returned UNKNOWN (an undecided induction) or a time-out counts
as a failure.
"""

import re
import sys
from pathlib import Path


def main():
    name, workdir = sys.argv[1], Path(sys.argv[2])
    status_file = workdir / "status"
    log_file = workdir / "logfile.txt"
    config_file = workdir / "config.sby"
    if not status_file.exists() or not log_file.exists() or not config_file.exists():
        print(f"{name}: FAIL, the run left no status (see {workdir})")
        return 1

    status = status_file.read_text().split()
    result = status[0] if status else "ERROR"
    log = log_file.read_text()
    config = config_file.read_text()

    engine = "unknown engine"
    match = re.search(r"^\[engines\]\s*\n\s*(\S[^\n]*)", config, re.M)
    if match:
        engine = match.group(1).strip()
    mode = re.search(r"^mode\s+(\S+)", config, re.M)
    depth = re.search(r"^depth\s+(\d+)", config, re.M)
    mode = mode.group(1) if mode else "bmc"
    depth = int(depth.group(1)) if depth else 20

    if mode == "bmc":
        kind = f"bounded, depth {depth}"
    elif mode == "cover":
        reached = len(re.findall(r"summary:\s+reached cover statement", log))
        kind = f"cover, {reached} reached by depth {depth}"
    elif "successful proof by k-induction" in log:
        kind = f"unbounded, k-induction at depth {depth}"
    elif engine.startswith("abc pdr"):
        kind = "unbounded, PDR"
    else:
        kind = "unbounded"

    seconds = re.findall(r"summary: Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)
    elapsed = f"{seconds[-1]} s" if seconds else "no time"

    if result != "PASS":
        failed = re.findall(r"(failed assertion [^\n]*|counterexample trace[^\n]*)", log)
        detail = f"; {failed[0]}" if failed else ""
        print(f"{name}: {result}, {engine}, {kind}, {elapsed}{detail}")
        return 1
    print(f"{name}: PASS, {engine}, {kind}, {elapsed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
