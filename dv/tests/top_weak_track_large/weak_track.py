#!/usr/bin/env python3
"""Weak-signal tracking runs: top-level handoffs and pull-in from set handoff errors."""

import argparse
import concurrent.futures
import os
import re
import statistics
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
FOLDER = "dv/tests/top_weak_track_large"

# weak-search dwell length per SF and chip SNR
BITS = {(2046, -40): 32, (2046, -35): 16, (30690, -40): 4, (30690, -35): 4}

NUMBER = re.compile(r"^-?\d+(\.\d+)?$")


def settings(args, spacing):
    # a setting given as SPACING:+name=value applies at that spacing only
    chosen = []
    for item in args.settings:
        if ":" in item:
            wanted, item = item.split(":", 1)
            if int(wanted) != spacing:
                continue
        chosen.append(item)
    return chosen


def top_runs(args):
    runs = []
    for sf in args.sf:
        for snr in args.snr:
            for spacing in args.spacing:
                for index, seed in enumerate(args.seeds):
                    frames = args.frames_2046 if sf == 2046 else args.frames_30690
                    plus = ["+sf=%d" % sf, "+snr=%d" % snr, "+spacing=%d" % spacing, "+stim_seed=%d" % seed,
                            "+random_place=1", "+bits=%d" % BITS[(sf, snr)], "+acc_check=0"]
                    if sf == 30690 and index >= args.frame_seeds_30690:
                        # TRACK held for a fixed time only, without waiting for frames
                        plus += ["+frames=0", "+frame_limit=%d" % args.hold_30690]
                        frames = 0
                    else:
                        plus += ["+frames=%d" % frames]
                    name = "top_sf%d_%ddB_sp%d_s%d" % (sf, -snr, spacing, seed)
                    runs.append(dict(kind="top", name=name, list=FOLDER + "/test.f", top="tb_top_weak_track_large",
                                     plus=plus + settings(args, spacing), frames=frames))
    return runs


def pull_in_runs(args):
    runs = []
    for sf in args.sf:
        for spacing in args.spacing:
            for code in (0.5, -0.5):
                for bins in (0.5, -0.5):
                    for seed in args.seeds:
                        plus = ["+sf=%d" % sf, "+snr=%d" % args.pull_in_snr, "+spacing=%d" % spacing,
                                "+stim_seed=%d" % seed, "+random_place=1", "+code=%g" % code, "+bins=%g" % bins,
                                "+hold=%d" % args.hold]
                        name = "pull_sf%d_sp%d_c%+g_b%+g_s%d" % (sf, spacing, code, bins, seed)
                        runs.append(dict(kind="pull", name=name, list=FOLDER + "/pull_in.f", top="tb_weak_pull_in",
                                         plus=plus + settings(args, spacing), frames=0))
    return runs


def run_one(run, args):
    log = os.path.join(args.out, run["name"] + ".log")
    # No random start: every register begins unknown, so that a word read
    # before it is written shows as unknown PRDATA.
    command = args.sim_cmd.format(list=run["list"], top=run["top"], seed=1, random="")
    # exec, so that a time-out stops the simulator and not only its shell
    command = "exec " + command + " " + " ".join(run["plus"])
    start = time.time()
    with open(log, "w") as handle:
        try:
            subprocess.run(command, shell=True, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=args.timeout)
        except subprocess.TimeoutExpired:
            handle.write("\nwall-clock time-out after %d s\n" % args.timeout)
    run["seconds"] = int(time.time() - start)
    return run


def parse(run, args):
    """Fill in the figures of a run, or the reason it gives none."""
    log = os.path.join(args.out, run["name"] + ".log")
    run["problem"] = None
    if not os.path.exists(log):
        run["problem"] = "no log"
        return
    lines = open(log, errors="replace").read().splitlines()
    results = [line for line in lines if line.startswith("RESULT ")]
    finished = any(line.strip() == "TEST PASSED" or "test failed with" in line for line in lines)
    if any("time-out" in line or "watchdog" in line for line in lines) or not finished:
        run["problem"] = "did not finish"
        return
    if len(results) != 1:
        run["problem"] = "%d RESULT lines" % len(results)
        return
    words = results[0].split()
    figures = {}
    try:
        for key, value in zip(words[2:-1:2], words[3:-1:2]):
            if not NUMBER.match(value):
                raise ValueError(value)
            figures[key] = float(value)
        if len(words) % 2 != 1 or words[-1] not in ("PASS", "FAIL"):
            raise ValueError(words[-1])
    except ValueError:
        run["problem"] = "unparsed line: " + results[0]
        return
    run.update(figures)
    # every error line of the simulator, the test's own included
    run["error_lines"] = [line for line in lines if line.startswith("ERROR:") and "test failed with" not in line]


def span(values, form):
    if not values:
        return "-"
    return (form + " to " + form) % (min(values), max(values))


def table(runs, args):
    groups = {}
    for run in runs:
        if run["kind"] == "top":
            key = (run["kind"], run["sf"], run["snr"], run["spacing"], 0.0, 0.0)
        else:
            key = (run["kind"], run["sf"], run["snr"], run["spacing"], run["code_set"], run["bins_set"])
        groups.setdefault(key, []).append(run)
    header = "%-5s %5s %4s %3s %-17s %-24s %5s %-11s %6s %-11s %6s %-17s %-13s %-13s %6s" % (
        "run", "SF", "SNR", "sp", "set error", "stimulus seeds", "TRACK", "TRACK ms", "median", "held ms",
        "losses", "frames", "handoff chips", "end Hz", "errors")
    print(header)
    print("-" * len(header))
    for key in sorted(groups):
        kind, sf, snr, spacing, code, bins = key
        members = groups[key]
        seeds = ",".join("%d" % run["seed"] for run in members)
        tracked = [run for run in members if run["track"] == 1]
        times = [run["track_ms"] for run in tracked]
        held = [run["held_ms"] for run in tracked]
        losses = sum(int(run["losses"]) for run in members)
        errors = sum(len(run["error_lines"]) for run in members)
        if kind == "top":
            asked = [run for run in members if run["frames"] > 0]
            frames = "%d of %d runs, %d" % (sum(1 for run in asked if run.get("delivered", 0) >= run["frames"]),
                                             len(asked), sum(run.get("delivered", 0) for run in members))
            setting = "search"
        else:
            frames = "-"
            setting = "%+.1f ch, %+.1f bin" % (code, bins)
        handoff = span([run["handoff_chips"] for run in members], "%.2f")
        end_hz = span([run["doppler_hz"] for run in tracked], "%.0f")
        print("%-5s %5d %4d %3d %-17s %-24s %5s %-11s %6s %-11s %6d %-17s %-13s %-13s %6d" % (
            kind, sf, snr, spacing, setting, seeds, "%d/%d" % (len(tracked), len(members)), span(times, "%.0f"),
            "%.0f" % statistics.median(times) if times else "-", span(held, "%.0f"), losses, frames,
            handoff, end_hz, errors))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True, help="simulator command with {list}, {top}, {seed} and {random}")
    parser.add_argument("--out", default="build/target/weak_track")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one run in seconds")
    parser.add_argument("--seeds", type=int, nargs="+", default=[61, 62, 63, 64, 65, 66, 67, 68])
    parser.add_argument("--sf", type=int, nargs="+", default=[2046, 30690])
    parser.add_argument("--snr", type=int, nargs="+", default=[-40, -35])
    parser.add_argument("--spacing", type=int, nargs="+", default=[13, 26])
    parser.add_argument("--pull-in-snr", type=int, default=-35)
    parser.add_argument("--frames-2046", type=int, default=2)
    parser.add_argument("--frames-30690", type=int, default=1)
    parser.add_argument("--frame-seeds-30690", type=int, default=1,
                        help="seeds of each SF 30,690 case that wait for frames; the others hold TRACK only")
    parser.add_argument("--hold-30690", type=int, default=60000000, help="cycles of TRACK held without frames")
    parser.add_argument("--hold", type=int, default=10922650, help="cycles of TRACK held after a pull-in")
    parser.add_argument("--settings", nargs="*", default=[],
                        help="register plusargs such as +loop0=306C0140, or 13:+loop0=306C0020 for one spacing")
    parser.add_argument("--only", choices=["top", "pull"], default=None)
    parser.add_argument("--keep", action="store_true", help="leave the logs of earlier runs in the folder")
    parser.add_argument("--no-run", action="store_true", help="judge the logs already in the folder")
    args = parser.parse_args()
    args.out = os.path.join(ROOT, args.out)
    os.makedirs(args.out, exist_ok=True)
    for name in os.listdir(args.out):
        if name.endswith(".log") and not (args.keep or args.no_run):
            os.remove(os.path.join(args.out, name))

    runs = []
    if args.only in (None, "top"):
        runs += top_runs(args)
    if args.only in (None, "pull"):
        runs += pull_in_runs(args)
    # the longest runs first, so that they do not end the target alone
    runs.sort(key=lambda run: (run["kind"] != "top", -("sf30690" in run["name"]), -run["frames"]))
    start = time.time()
    if args.no_run:
        for run in runs:
            run["seconds"] = 0
    else:
        print("%d runs, %d at a time, logs in %s" % (len(runs), args.jobs, os.path.relpath(args.out, ROOT)))
        sys.stdout.flush()
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            list(pool.map(lambda run: run_one(run, args), runs))

    broken = []
    for run in runs:
        parse(run, args)
        if run["problem"]:
            broken.append(run)
    good = [run for run in runs if not run["problem"]]
    table(good, args)
    print()
    if not args.no_run:
        print("%d runs in %d s, the longest %d s" % (len(runs), time.time() - start,
                                                    max(run["seconds"] for run in runs)))

    status = 0
    for run in broken:
        print("%s: FAILED, %s" % (run["name"], run["problem"]))
        status = 1
    missed = []
    for run in good:
        short = run["kind"] == "top" and run["frames"] > 0 and run["delivered"] < run["frames"]
        if run["track"] != 1 or run["losses"] != 0 or short or run["error_lines"]:
            missed.append(run)
    for run in missed:
        reasons = []
        if run["track"] != 1:
            reasons.append("no TRACK")
        if run["losses"]:
            reasons.append("%d losses of lock" % run["losses"])
        if run["kind"] == "top" and run["frames"] > 0 and run["delivered"] < run["frames"]:
            reasons.append("%d of %d frames" % (run["delivered"], run["frames"]))
        if run["error_lines"]:
            reasons.append("error: " + run["error_lines"][0][7:].strip())
        print("%s: %s" % (run["name"], "; ".join(reasons)))
    if broken:
        print("weak-signal tracking: %d runs gave no figures" % len(broken))
    if missed or broken:
        print("weak-signal tracking target MISSED")
        return 1
    print("weak-signal tracking target met")
    return status


if __name__ == "__main__":
    sys.exit(main())
