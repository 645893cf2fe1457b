#!/usr/bin/env python3
"""Check the model's FFT against NumPy's double-precision FFT."""
import ctypes
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))


def build_library(build_dir):
    os.makedirs(build_dir, exist_ok=True)
    lib = os.path.join(build_dir, "libgb_fft_model.so")
    cmd = ["gcc", "-O2", "-shared", "-fPIC", "-I", HERE,
           os.path.join(HERE, "gb_rx_fft.c"), "-lm", "-o", lib]
    subprocess.run(cmd, check=True)
    return ctypes.CDLL(lib)


def model_fft(lib, x, log2n, fixed, sched):
    n = 1 << log2n
    i32 = ctypes.c_int32 * n
    in_re = i32(*[int(v) for v in x.real])
    in_im = i32(*[int(v) for v in x.imag])
    out_re = i32()
    out_im = i32()
    mask = ctypes.c_int()
    sats = ctypes.c_int()
    e = lib.gb_fft_model(in_re, in_im, out_re, out_im, log2n, fixed, sched,
                         ctypes.byref(mask), ctypes.byref(sats))
    y = np.array(out_re[:], dtype=np.float64) + 1j * np.array(out_im[:], dtype=np.float64)
    return y, e, mask.value, sats.value


def vectors(log2n, rng):
    n = 1 << log2n
    k = np.arange(n)
    tone = np.round(12000 * np.exp(2j * np.pi * (n / 8 + 0.37) * k / n))
    noise = np.clip(np.round(rng.normal(0, 3000, n) + 1j * rng.normal(0, 3000, n)), -16384, 16383)
    full = rng.choice([-16384, 16383], n) + 1j * rng.choice([-16384, 16383], n)
    impulse = np.zeros(n, dtype=complex)
    impulse[5 % n] = 16383 - 16384j
    small = np.round(rng.normal(0, 200, n) + 1j * rng.normal(0, 200, n))
    return [("tone", tone), ("noise", noise), ("full-scale", full), ("impulse", impulse), ("small-noise", small)]


def main():
    build_dir = os.path.join(ROOT, "build", "fft_check")
    if len(sys.argv) > 1:
        build_dir = sys.argv[1]
    try:
        lib = build_library(build_dir)
    except (OSError, subprocess.CalledProcessError) as err:
        print("FAIL cannot build the model library: %s" % err)
        return 1
    lib.gb_fft_bound.restype = ctypes.c_double

    failures = 0
    checks = 0

    # twiddles against the stated 1.56 LSB bound
    wr = ctypes.c_int32()
    wi = ctypes.c_int32()
    worst = 0.0
    for t in range(8192):
        lib.gb_fft_twiddle(t, ctypes.byref(wr), ctypes.byref(wi))
        ref = 65536 * np.exp(-2j * np.pi * t / 16384)
        worst = max(worst, abs(wr.value - ref.real), abs(wi.value - ref.imag))
    checks += 1
    if worst > 1.56:
        print("FAIL twiddle error %.3f over 1.56" % worst)
        failures += 1
    print("twiddles: worst part error %.3f LSB" % worst)

    rng = np.random.default_rng(1)
    for log2n in range(7, 15):
        n = 1 << log2n
        all_ones = (1 << 14) - 1
        low_open = all_ones & ~0x7
        for name, x in vectors(log2n, rng):
            modes = [("bfp", 0, 0), ("fixed-all", 1, all_ones)]
            if name in ("small-noise", "impulse"):
                modes.append(("fixed-partial", 1, low_open))
            for mode, fixed, sched in modes:
                if name == "impulse" and mode == "fixed-partial":
                    x = x / 16
                    x = np.round(x)
                y, e, mask, sats = model_fft(lib, x, log2n, fixed, sched)
                ref = np.fft.fft(x) / 2.0 ** e
                err = np.max(np.abs(y - ref))
                bound = lib.gb_fft_bound(log2n, mask)
                checks += 1
                status = "ok"
                if sats:
                    status = "FAIL saturated %d parts" % sats
                    failures += 1
                elif err > bound:
                    status = "FAIL error over bound"
                    failures += 1
                print("%5d %-12s %-13s e=%2d err=%7.3f bound=%7.2f %s" % (n, name, mode, e, err, bound, status))

    print("%d passed, %d failed" % (checks - failures, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
