#!/usr/bin/env python3
"""Run every test folder of dv/tests in parallel and print a summary."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))


def known_failures(path):
    names = {}
    if not os.path.exists(path):
        return names
    with open(path) as handle:
        for line in handle:
            fields = line.split(None, 2)
            if len(fields) >= 2 and fields[0] == "failing":
                names[fields[1]] = fields[2].strip() if len(fields) > 2 else ""
    return names


def read_times(path):
    times = {}
    if not os.path.exists(path):
        return times
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2:
                times[fields[1]] = float(fields[0])
    return times


def write_times(path, times):
    with open(path, "w") as handle:
        for name in sorted(times):
            handle.write("%d %s\n" % (times[name], name))


def longest_first(tests, times):
    """Tests without a time go first, because one of them may be the longest."""
    unknown = [name for name in tests if name not in times]
    known = sorted((name for name in tests if name in times), key=lambda name: -times[name])
    return unknown + known


def run_test(name, args):
    folder = os.path.join("dv", "tests", name)
    listing = os.path.join(folder, "test.f")
    seed = "1"
    seed_file = os.path.join(ROOT, folder, "seed")
    if os.path.exists(seed_file):
        seed = open(seed_file).read().strip()
    log_path = os.path.join(ROOT, args.out, "test_%s.log" % name)
    start = time.time()
    if not os.path.exists(os.path.join(ROOT, listing)):
        with open(log_path, "w") as log:
            log.write("missing %s\n" % listing)
        return name, "FAIL", 0
    random = ""
    module_file = os.path.join(ROOT, folder, "random_start")
    if os.path.exists(module_file):
        module = open(module_file).read().strip()
        random = args.random_start.format(seed=seed, module=module)
    command = args.sim_cmd.format(list=listing, top="tb_" + name, seed=seed, random=random)
    with open(log_path, "w") as log:
        try:
            done = subprocess.run(command, shell=True, cwd=ROOT, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=args.timeout)
            code = done.returncode
        except subprocess.TimeoutExpired:
            log.write("\nwall-clock time-out after %d s\n" % args.timeout)
            code = -1
    with open(log_path) as log:
        passed = code == 0 and any(line.strip() == "TEST PASSED" for line in log)
    return name, "PASS" if passed else "FAIL", int(time.time() - start)


def run_check(path, args):
    name = os.path.splitext(os.path.basename(path))[0]
    log_path = os.path.join(ROOT, args.out, "py_%s.log" % name)
    start = time.time()
    if not os.path.exists(os.path.join(ROOT, path)):
        return name, "FAIL", 0
    with open(log_path, "w") as log:
        code = subprocess.run([sys.executable, path], cwd=ROOT, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    return name, "PASS" if code == 0 else "FAIL", int(time.time() - start)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--random-start", default="")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--out", default="build/make")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--check", action="append", default=[])
    parser.add_argument("--times", default="dv/test_times.txt",
                        help="seconds of each test in an earlier run, for the order")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    os.makedirs(os.path.join(ROOT, args.out), exist_ok=True)
    tests = args.tests or sorted(name for name in os.listdir(os.path.join(ROOT, "dv", "tests"))
                                 if os.path.isfile(os.path.join(ROOT, "dv", "tests", name, "test.f")))
    known = known_failures(os.path.join(ROOT, args.known))

    # The longest tests start first, so that they do not set the length of the run
    # alone at its end. Times of this tree's last run come before the committed ones.
    times = read_times(os.path.join(ROOT, args.times))
    last_path = os.path.join(ROOT, args.out, "test_times.txt")
    last = read_times(last_path)
    times.update(last)
    order = longest_first(tests, times)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        test_futures = {name: pool.submit(run_test, name, args) for name in order}
        check_futures = [pool.submit(run_check, path, args) for path in args.check]
        results = [test_futures[name].result() for name in tests]
        results += [future.result() for future in check_futures]

    for name, result, seconds in results[:len(tests)]:
        if result == "PASS":
            last[name] = seconds
    write_times(last_path, last)

    status = 0
    counts = {}
    for name, result, seconds in results:
        if name in known:
            result += "(known)"
        elif result == "FAIL":
            status = 1
        counts[result] = counts.get(result, 0) + 1
        print("%-28s %-12s %5d s" % (name, result, seconds))
    stale = sorted(name for name, result, _ in results if name in known and result == "PASS")
    print()
    for result in sorted(counts):
        print("  %-12s %d" % (result, counts[result]))
    for name in stale:
        print("  %s passes but is listed as failing in %s" % (name, args.known))
    return status


if __name__ == "__main__":
    sys.exit(main())
