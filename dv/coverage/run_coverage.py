#!/usr/bin/env python3
"""Build and run the coverage tests in the second simulator, then merge their data."""

import argparse
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


class Scheduler:
    """Runs tasks of (urgency, cores, kind, function) on a count of cores.

    The most urgent ready task starts as soon as a core is free, even where it
    takes more than one, so that no core waits for a second to come free. A
    function may return further tasks, which are then ready. Runs beyond the
    run limit wait.
    """

    def __init__(self, cores, run_limit):
        self.free = cores
        self.run_limit = run_limit
        self.runs = 0
        self.active = 0
        self.ready = []
        self.count = 0
        self.condition = threading.Condition()

    def push(self, tasks):
        for urgency, cores, kind, function in tasks:
            self.count += 1
            self.ready.append((-urgency, self.count, cores, kind, function))
        self.ready.sort(key=lambda task: task[:2])

    def next_task(self):
        for task in self.ready:
            if task[3] == "run" and self.runs >= self.run_limit:
                continue
            return task if self.free > 0 else None
        return None

    def work(self, task):
        _, _, cores, kind, function = task
        more = []
        try:
            more = function() or []
        finally:
            with self.condition:
                self.free += cores
                self.active -= 1
                if kind == "run":
                    self.runs -= 1
                self.push(more)
                self.condition.notify_all()

    def run_all(self, tasks):
        with self.condition:
            self.push(tasks)
            while self.ready or self.active:
                task = self.next_task()
                if task is None:
                    self.condition.wait()
                    continue
                self.ready.remove(task)
                self.free -= task[2]
                self.active += 1
                if task[3] == "run":
                    self.runs += 1
                threading.Thread(target=self.work, args=(task,)).start()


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
    """Exit code, wall seconds and CPU seconds (user and system, children included) of a command."""
    start = time.time()
    with open(log_path, "w") as log:
        log.write(command + "\n")
        log.flush()
        process = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except OSError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        code = process.returncode
        if expired.is_set():
            log.write("\nwall-clock time-out after %d s\n" % timeout)
            code = -1
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def build(test, args):
    obj = os.path.join(args.out, "build", test)
    os.makedirs(os.path.join(ROOT, obj), exist_ok=True)
    listing = os.path.join("dv", "tests", test, "test.f")
    if not os.path.exists(os.path.join(ROOT, listing)):
        return test, False, 0.0, 0.0
    if args.reuse and os.path.exists(os.path.join(ROOT, obj, "sim")):
        return test, True, 0.0, 0.0
    options = args.options
    if test in args.long:
        options = args.long_options
    elif test in args.short:
        options = args.short_options
    command = args.build_cmd.format(list=listing, top="tb_" + test, obj=obj, threads=build_threads(test, args),
                                    options=options)
    code, seconds, cpu = shell(command, os.path.join(ROOT, obj, "build.log"), args.timeout)
    ok = code == 0 and os.path.exists(os.path.join(ROOT, obj, "sim"))
    if args.verbose:
        print("built %s in %.0f s%s" % (test, seconds, "" if ok else ", FAILED"), flush=True)
    return test, ok, seconds, cpu


def build_threads(test, args):
    """Half the jobs for a long test, whose build starts first and leads to the longest run, else two."""
    if test in args.long:
        return max(args.build_threads, args.jobs // 2)
    return args.build_threads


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
    code, seconds, cpu = shell(command, log_path, args.timeout)
    with open(log_path, errors="replace") as log:
        passed = code == 0 and any(line.strip() == "TEST PASSED" for line in log)
    has_data = os.path.exists(os.path.join(ROOT, data))
    if args.verbose:
        print("ran %s in %.0f s, %s" % (name, seconds, "passed" if passed else "FAILED"), flush=True)
    return name, passed, has_data, seconds, cpu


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


def coverage_times(paths):
    """Seconds of each build and run in earlier runs of make coverage, keyed by (KIND, NAME); later files win."""
    times = {}
    for path in paths:
        path = os.path.join(ROOT, path)
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 3 and fields[1] in ("build", "run"):
                    times[(fields[1], fields[2])] = float(fields[0])
    return times


def write_coverage_times(path, times):
    with open(os.path.join(ROOT, path), "w") as handle:
        for kind, name in sorted(times, key=lambda key: (key[0], key[1])):
            handle.write("%d %s %s\n" % (times[(kind, name)], kind, name))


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
    parser.add_argument("--times", nargs="*", default=["dv/test_times.txt", "build/make/test_times.txt"],
                        help="files of test times, for the order")
    parser.add_argument("--coverage-times", nargs="*", default=[],
                        help="more files of build and run times of make coverage, for the order")
    parser.add_argument("--options", default="", help="build options of a test in neither list below")
    parser.add_argument("--long", nargs="*", default=[], help="tests whose runs are long")
    parser.add_argument("--long-options", default="", help="build options of the long tests")
    parser.add_argument("--short", nargs="*", default=[], help="tests whose runs take seconds")
    parser.add_argument("--short-options", default="", help="build options of the short tests")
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
    # Each build uses two threads, so half as many builds as jobs run at once,
    # and a long test's build half the jobs.
    args.build_threads = 2 if args.jobs >= 2 else 1
    status = 0
    rows = []

    # Builds and runs share JOBS cores: a build takes build_threads of them and
    # a run one, and at most run_jobs runs go at once. The long tests go
    # first, then the others by the length of their build and longest run,
    # and a build's runs are ready as soon as it is done, ahead of the builds
    # of shorter tests. The times come from this step's last run, in
    # OUT/times.txt, and those of make test stand in for a test that it does
    # not hold.
    times = test_times(args.times)
    last_path = os.path.join(args.out, "times.txt")
    cov_times = coverage_times(args.coverage_times + [last_path])

    def urgency(test):
        first = 1e9 if test in args.long else 0
        longest = max((cov_times.get(("run", name), -1) for name, test_, _ in runs if test_ == test), default=-1)
        if longest < 0 or ("build", test) not in cov_times:
            return first + times.get(test, 0)
        return first + cov_times[("build", test)] + longest

    built = {}
    results = []
    lock = threading.Lock()

    def run_task(name, test, plusargs):
        result = run(name, test, plusargs, args)
        with lock:
            results.append(result)

    def build_task(test):
        done = build(test, args)
        built[test] = done[1]
        with lock:
            rows.append(("build", test, "PASS" if done[1] else "FAILED", done[2], done[3]))
            if done[1] and done[2] > 0:
                cov_times[("build", test)] = done[2]
        if not done[1] or args.build_only:
            return []
        first = 1e9 if test in args.long else 0
        return [(first + cov_times.get(("run", run_[0]), times.get(test, 0)), 1, "run",
                 lambda run_=run_: run_task(*run_)) for run_ in runs if run_[1] == test]

    os.makedirs(os.path.join(ROOT, args.out), exist_ok=True)
    scheduler = Scheduler(max(args.jobs, args.build_threads), max(1, args.run_jobs or args.jobs))
    scheduler.run_all([(urgency(test), build_threads(test, args), "build", lambda test=test: build_task(test))
                       for test in tests])
    status = 1 if any(not ok for ok in built.values()) else 0

    data = []
    for name, passed, has_data, seconds, cpu in results:
        result = "PASS" if passed else "FAILED"
        if passed:
            cov_times[("run", name)] = seconds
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
        rows.append(("run", name, result, seconds, cpu))
    for name, test, _ in runs:
        if not built.get(test):
            rows.append(("run", name, "not built", 0.0, 0.0))
    write_coverage_times(last_path, cov_times)

    print("%-5s %-30s %-28s %8s %8s" % ("", "", "", "wall", "CPU"))
    for kind, name, result, seconds, cpu in rows:
        print("%-5s %-30s %-28s %6.0f s %6.0f s" % (kind, name, result, seconds, cpu))
    print("CPU time of the builds %.0f s, of the runs %.0f s" %
          (sum(row[4] for row in rows if row[0] == "build"), sum(row[4] for row in rows if row[0] == "run")))

    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(os.path.join(ROOT, merged)):
        os.remove(os.path.join(ROOT, merged))
    if not data:
        print("no coverage data to merge")
        return 1
    command = args.merge_cmd.format(out=merged, inputs=" ".join(shlex.quote(path) for path in data))
    code, _, _ = shell(command, os.path.join(ROOT, args.out, "merge.log"), args.timeout)
    if code != 0 or not os.path.exists(os.path.join(ROOT, merged)):
        print("merge of the coverage data failed, see %s" % os.path.join(args.out, "merge.log"))
        return 1
    print("merged %d coverage files into %s; builds and runs took %.0f s with %d jobs" %
          (len(data), merged, time.time() - started, args.jobs))
    return status


if __name__ == "__main__":
    sys.exit(main())
