#!/usr/bin/env python3
"""Build and run the coverage tests in the second simulator, then merge their data."""

import argparse
import concurrent.futures
import contextlib
import os
import shlex
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


class Slots:
    """A count of free cores, taken and given back in any amount."""

    def __init__(self, count):
        self.free = count
        self.condition = threading.Condition()

    @contextlib.contextmanager
    def take(self, count):
        with self.condition:
            self.condition.wait_for(lambda: self.free >= count)
            self.free -= count
        try:
            yield
        finally:
            with self.condition:
                self.free += count
                self.condition.notify_all()


def read_list(path):
    """Lines of NAME TEST [PLUSARGS...]: run NAME from the folder of TEST."""
    runs = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            runs.append((fields[0], fields[1], " ".join(fields[2:])))
    return runs


def known_failures(path):
    names = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split(None, 2)
                if len(fields) >= 2 and fields[0] == "failing":
                    names.add(fields[1])
    return names


def shell(command, log_path, timeout):
    start = time.time()
    with open(log_path, "w") as log:
        log.write(command + "\n")
        log.flush()
        try:
            code = subprocess.run(command, shell=True, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            log.write("\nwall-clock time-out after %d s\n" % timeout)
            code = -1
    return code, time.time() - start


def build(test, args):
    obj = os.path.join(args.out, "build", test)
    os.makedirs(os.path.join(ROOT, obj), exist_ok=True)
    listing = os.path.join("dv", "tests", test, "test.f")
    if not os.path.exists(os.path.join(ROOT, listing)):
        return test, False, 0.0
    if args.reuse and os.path.exists(os.path.join(ROOT, obj, "sim")):
        return test, True, 0.0
    command = args.build_cmd.format(list=listing, top="tb_" + test, obj=obj, threads=args.build_threads)
    code, seconds = shell(command, os.path.join(ROOT, obj, "build.log"), args.timeout)
    ok = code == 0 and os.path.exists(os.path.join(ROOT, obj, "sim"))
    if args.verbose:
        print("built %s in %.0f s%s" % (test, seconds, "" if ok else ", FAILED"), flush=True)
    return test, ok, seconds


def run(name, test, plusargs, args):
    obj = os.path.join(args.out, "build", test)
    folder = os.path.join(args.out, "run", name)
    os.makedirs(os.path.join(ROOT, folder), exist_ok=True)
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(os.path.join(ROOT, data)):
        os.remove(os.path.join(ROOT, data))
    seed = "1"
    seed_file = os.path.join(ROOT, "dv", "tests", test, "seed")
    if os.path.exists(seed_file):
        seed = open(seed_file).read().strip()
    command = args.run_cmd.format(obj=obj, seed=seed, data=data, plusargs=plusargs)
    log_path = os.path.join(ROOT, folder, "run.log")
    code, seconds = shell(command, log_path, args.timeout)
    with open(log_path, errors="replace") as log:
        passed = code == 0 and any(line.strip() == "TEST PASSED" for line in log)
    has_data = os.path.exists(os.path.join(ROOT, data))
    if args.verbose:
        print("ran %s in %.0f s, %s" % (name, seconds, "passed" if passed else "FAILED"), flush=True)
    return name, passed, has_data, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-cmd", required=True)
    parser.add_argument("--run-cmd", required=True)
    parser.add_argument("--merge-cmd", required=True)
    parser.add_argument("--list", default="dv/coverage/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--run-jobs", type=int, default=0, help="runs at once, JOBS if 0")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--reuse", action="store_true", help="keep a build that is already there")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("only", nargs="*", help="run names to keep, all if empty")
    args = parser.parse_args()

    started = time.time()
    runs = read_list(os.path.join(ROOT, args.list))
    if args.only:
        runs = [run_ for run_ in runs if run_[0] in args.only]
    known = known_failures(os.path.join(ROOT, args.known))
    tests = []
    for _, test, _ in runs:
        if test not in tests:
            tests.append(test)
    # Each build uses two threads, so half as many builds as jobs run at once.
    args.build_threads = 2 if args.jobs >= 2 else 1
    status = 0
    rows = []

    # Builds and runs share JOBS cores: a build takes build_threads of them and
    # a run one, and at most run_jobs runs go at once. A build's runs start as
    # soon as it is done, while later builds go on.
    slots = Slots(max(args.jobs, args.build_threads))
    run_gate = threading.Semaphore(max(1, args.run_jobs or args.jobs))
    built = {}
    results = []
    lock = threading.Lock()

    def run_task(name, test, plusargs):
        with run_gate:
            with slots.take(1):
                result = run(name, test, plusargs, args)
        with lock:
            results.append(result)

    def build_task(test):
        with slots.take(args.build_threads):
            done = build(test, args)
        built[test] = done[1]
        with lock:
            rows.append(("build", test, "PASS" if done[1] else "FAILED", done[2]))
        if done[1] and not args.build_only:
            return [pool.submit(run_task, name, test, plusargs) for name, test_, plusargs in runs if test_ == test]
        return []

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tests) + len(runs) + 1) as pool:
        pending = [pool.submit(build_task, test) for test in tests]
        for future in pending:
            for inner in future.result():
                inner.result()
    status = 1 if any(not ok for ok in built.values()) else 0

    data = []
    for name, passed, has_data, seconds in results:
        result = "PASS" if passed else "FAILED"
        if not has_data:
            result += ", no coverage data"
            status = 1
        elif passed:
            data.append(os.path.join(args.out, "run", name, "coverage.dat"))
        if not passed:
            if name in known:
                result += " (known)"
            else:
                status = 1
        rows.append(("run", name, result, seconds))
    for name, test, _ in runs:
        if not built.get(test):
            rows.append(("run", name, "not built", 0.0))

    for kind, name, result, seconds in rows:
        print("%-5s %-30s %-28s %6.0f s" % (kind, name, result, seconds))

    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(os.path.join(ROOT, merged)):
        os.remove(os.path.join(ROOT, merged))
    if not data:
        print("no coverage data to merge")
        return 1
    command = args.merge_cmd.format(out=merged, inputs=" ".join(shlex.quote(path) for path in data))
    code, _ = shell(command, os.path.join(ROOT, args.out, "merge.log"), args.timeout)
    if code != 0 or not os.path.exists(os.path.join(ROOT, merged)):
        print("merge of the coverage data failed, see %s" % os.path.join(args.out, "merge.log"))
        return 1
    print("merged %d coverage files into %s; builds and runs took %.0f s with %d jobs" %
          (len(data), merged, time.time() - started, args.jobs))
    return status


if __name__ == "__main__":
    sys.exit(main())
