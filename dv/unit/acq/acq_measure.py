#!/usr/bin/env python3
"""Measure detection and false alarms of the acquisition reference at a given SNR."""

import argparse
import math
import multiprocessing
import sys

import numpy as np

import acq_ref
from acq_scene import FS, N, noise, preamble, quantize

AMPLITUDE = 400.0


def trial(args):
    index, acq_n, snr_db, seed = args
    rng = np.random.default_rng(seed * 100003 + index)
    sigma = AMPLITUDE / 10 ** (snr_db / 20)
    start = 600 + rng.uniform(0, N)
    freq = rng.uniform(-150e3, 150e3)
    hold = N // 2 + 3 * acq_n // 4 + 64
    frames = int(start) + 10 * N + hold + 2 * acq_n + 256
    ring = noise(rng, (2, frames), sigma)
    ring[0] += preamble(frames, start, freq, AMPLITUDE, rng.uniform(0, 2 * math.pi))
    ring = quantize(ring)
    acq = acq_ref.Acq(2, acq_n)
    grid = acq_n - 1
    while grid < frames:
        acq.sweep(ring, grid)
        grid += acq_n // 2
    tsync = start + 10 * N
    hits = []
    others = 0
    for conf in acq.confs:
        t_err = acq_ref.s32(conf["frame"] - int(tsync)) + conf["frac"] / 256.0 - (tsync - int(tsync))
        f_err = acq_ref.s32(conf["freq"]) / 2 ** 32 * FS - freq
        if conf["ch"] == 0 and abs(t_err) < 4 and abs(f_err) < 700:
            hits.append((t_err, f_err))
        else:
            others += 1
    return len(hits) == 1, hits[:1], others


def noise_run(args):
    index, acq_n, windows, seed = args
    rng = np.random.default_rng(seed * 7919 + index)
    sweeps = windows // 2
    frames = acq_n + (sweeps - 1) * (acq_n // 2)
    ring = quantize(noise(rng, (2, frames), AMPLITUDE / 10 ** (-12 / 20)))
    acq = acq_ref.Acq(2, acq_n)
    grid = acq_n - 1
    while grid < frames:
        acq.sweep(ring, grid)
        grid += acq_n // 2
    return len(acq.confs), 2 * sweeps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--acq-n", type=int, default=512)
    parser.add_argument("--snr", type=float, default=-12.0)
    parser.add_argument("--preambles", type=int, default=2000)
    parser.add_argument("--windows", type=int, default=10000)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--enforce", action="store_true", help="fail if a target is missed")
    args = parser.parse_args()

    print("acq-measure: %d preambles at %.1f dB SNR per channel sample and %d noise windows, ACQ_N=%d, "
          "in the reference model of the chapter" % (args.preambles, args.snr, args.windows, args.acq_n))
    with multiprocessing.Pool(args.jobs) as pool:
        detected = 0
        extra = 0
        errors = []
        jobs = [(i, args.acq_n, args.snr, args.seed) for i in range(args.preambles)]
        for done, (hit, first, others) in enumerate(pool.imap(trial, jobs, chunksize=4), 1):
            detected += hit
            extra += others
            errors += first
            if done % 50 == 0 or done == args.preambles:
                print("acq-measure: %d preambles, %d detected" % (done, detected))
        chunk = 500
        runs = [(i, args.acq_n, chunk, args.seed) for i in range(max(1, args.windows // chunk))]
        alarms = 0
        windows = 0
        for count, (found, seen) in enumerate(pool.imap(noise_run, runs), 1):
            alarms += found
            windows += seen
            if count % 4 == 0 or count == len(runs):
                print("acq-measure: %d noise windows, %d false alarms" % (windows, alarms))

    rate = detected / args.preambles
    errors = np.array(errors) if errors else np.zeros((1, 2))
    bin_hz = FS / args.acq_n
    print("acq-measure: detection %.2f %% (%d of %d), target 99 %%" % (100 * rate, detected, args.preambles))
    print("acq-measure: false alarms %d in %d noise windows, target at most 1 per 10000" % (alarms, windows))
    print("acq-measure: other confirmations next to preambles %d" % extra)
    print("acq-measure: t_sync error rms %.3f frames, offset error rms %.1f Hz (%.3f bin), max %.1f Hz" %
          (math.sqrt((errors[:, 0] ** 2).mean()), math.sqrt((errors[:, 1] ** 2).mean()),
           math.sqrt((errors[:, 1] ** 2).mean()) / bin_hz, np.abs(errors[:, 1]).max()))
    met = rate >= 0.99 and alarms * 10000 <= windows
    print("acq-measure: targets %s" % ("met" if met else "missed"))
    if args.enforce:
        print("%d passed, %d failed" % (1 if met else 0, 0 if met else 1))
        return 0 if met else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
