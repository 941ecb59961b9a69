#!/usr/bin/env python3
"""Acquisition misses by stage beside an ideal floating-point detector"""

import argparse
import collections
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "acq"))

import acq_ref  # noqa: E402
from acq_scene import FS, N, noise, preamble, quantize  # noqa: E402

AMPLITUDE = 400.0
STATES = ("FREE", "OPEN", "DETECTED", "CROSSED", "CONFIRMING", "HELD")
STAGES = ("detected", "never opened", "opened, not detected", "detected, not confirmed",
          "confirmed, discarded", "confirmed, wrong or suppressed")


class TracedAcq(acq_ref.Acq):
    """Chapter reference that keeps the furthest state of channel 0 and its resolved entries"""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.furthest = 0
        self.resolved = []

    def resolve(self, ch, e):
        result = super().resolve(ch, e)
        if ch == 0:
            self.resolved.append((e.rc, result))
        return result

    def sweep(self, ring, g):
        super().sweep(ring, g)
        for e in self.entries[0]:
            if e is not None and e.state in STATES:
                self.furthest = max(self.furthest, STATES.index(e.state))


def ideal_statistic(samples, start, freq, sigma):
    """Largest bin of the eight up-chirps dechirped on the true grid, summed without phase, in noise units"""
    total = 0.0
    for chirp in range(8):
        first = int(math.ceil(start)) + chirp * N
        frames = np.arange(first, first + N)
        u = (frames - start) % N
        reference = np.exp(-2j * np.pi * (u * u - N * u) / (4 * N))
        total = total + np.abs(np.fft.fft(samples[frames] * reference, 4 * N)) ** 2 / (N * sigma ** 2)
    return float(total.max())


def ideal_threshold(windows=10000):
    """Noise level of the ideal sum for one false alarm in the given number of windows (Gamma(8) tail)"""
    target = 1.0 / (windows * N)
    low, high = 8.0, 200.0
    for _ in range(60):
        middle = (low + high) / 2
        tail = math.exp(-middle) * sum(middle ** i / math.factorial(i) for i in range(8))
        low, high = (middle, high) if tail > target else (low, middle)
    return high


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

    # Run the chapter's rules
    acq = TracedAcq(2, acq_n)
    grid = acq_n - 1
    while grid < frames:
        acq.sweep(ring, grid)
        grid += acq_n // 2

    # Classify the outcome by the furthest stage reached
    tsync = start + 10 * N
    hits = 0
    for conf in acq.confs:
        t_err = acq_ref.s32(conf["frame"] - int(tsync)) + conf["frac"] / 256.0 - (tsync - int(tsync))
        f_err = acq_ref.s32(conf["freq"]) / 2 ** 32 * FS - freq
        if conf["ch"] == 0 and abs(t_err) < 4 and abs(f_err) < 700:
            hits += 1
    if hits == 1:
        stage = STAGES[0]
    elif acq.furthest < 1:
        stage = STAGES[1]
    elif acq.furthest < 2:
        stage = STAGES[2]
    elif not any(result is not None for _, result in acq.resolved):
        stage = STAGES[3] if not acq.resolved else STAGES[4]
    else:
        stage = STAGES[5]
    detail = []
    for rc, result in acq.resolved:
        if result is None:
            detail.append("Rc %+d, discarded" % (rc - (start + 8 * N)))
        else:
            detail.append("Rc %+d, t_sync %+.0f, offset %+.0f Hz" % (
                rc - (start + 8 * N), result["frame"] - tsync,
                acq_ref.s32(result["freq"]) / 2 ** 32 * FS - freq))
    phase = (start - (acq_n - 1)) % (acq_n // 2)
    ideal = ideal_statistic(ring[0].astype(complex), start, freq, sigma)
    return index, stage, freq, start % N, phase, ideal, detail


def histogram(rows, key, edges):
    counts = collections.Counter()
    for row in rows:
        value = key(row)
        for low, high in zip(edges[:-1], edges[1:]):
            if low <= value < high:
                counts[(low, high)] += 1
    return ", ".join("%g..%g: %d" % (low, high, counts[(low, high)]) for low, high in zip(edges[:-1], edges[1:]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--acq-n", type=int, default=512)
    parser.add_argument("--snr", type=float, default=-12.0)
    parser.add_argument("--preambles", type=int, default=400)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    print("acq-float: %d preambles at %.1f dB, ACQ_N=%d, the same trials as acq_measure.py" %
          (args.preambles, args.snr, args.acq_n))
    stages = collections.Counter()
    ideal = []
    misses = []
    jobs = [(i, args.acq_n, args.snr, args.seed) for i in range(args.first, args.first + args.preambles)]
    with multiprocessing.Pool(args.jobs) as pool:
        for done, row in enumerate(pool.imap(trial, jobs, chunksize=4), 1):
            index, stage, freq, s0, phase, peak, detail = row
            stages[stage] += 1
            ideal.append(peak)
            if stage != STAGES[0]:
                misses.append(row)
                print("acq-float: miss %d, %s, offset %+.0f Hz, start %.1f into the chirp, %.1f after a grid "
                      "window start | %s" % (index, stage, freq, s0, phase, "; ".join(detail)))
            if done % 50 == 0:
                print("acq-float: %d preambles, %d detected" % (done, stages[STAGES[0]]))

    # Report the stages and where the misses lie
    print("acq-float: stages %s" % ", ".join("%s %d" % (stage, stages[stage]) for stage in STAGES))
    print("acq-float: misses by offset (kHz): %s" %
          histogram(misses, lambda row: row[2] / 1e3, [-150, -100, -50, 0, 50, 100, 150.01]))
    print("acq-float: misses by start into the chirp (frames): %s" %
          histogram(misses, lambda row: row[3], [0, 128, 256, 384, 512]))
    print("acq-float: misses by phase against the window grid (frames): %s" %
          histogram(misses, lambda row: row[4], [0, args.acq_n // 8, args.acq_n // 4, 3 * args.acq_n // 8,
                                                 args.acq_n // 2]))
    threshold = ideal_threshold()
    ideal = np.array(ideal)
    print("acq-float: ideal detector, eight up-chirps on the true grid: smallest peak %.1f, threshold %.1f "
          "for one false alarm in 10,000 windows, detection %.2f %%" %
          (ideal.min(), threshold, 100.0 * (ideal >= threshold).mean()))


if __name__ == "__main__":
    main()
