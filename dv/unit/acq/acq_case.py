#!/usr/bin/env python3
"""Write one acquisition test case: channel samples and the reference's confirmations."""

import argparse
import json
import math
import os
import sys

import numpy as np

import acq_ref
from acq_scene import FS, N

OVERSAMPLE = 4


def lowpass():
    # Stand-in for the filter-bank prototype: Kaiser sinc, -6 dB at 320 kHz, at four times the channel rate
    taps = 96
    n = np.arange(taps) - (taps - 1) / 2
    cutoff = 320e3 / (FS * OVERSAMPLE)
    h = 2 * cutoff * np.sinc(2 * cutoff * n) * np.kaiser(taps, 5.65)
    return h / h.sum()


def rrc(rolloff, sps, span=8):
    """Root-raised-cosine taps at sps samples per symbol, scaled to unit mean power."""
    n = np.arange(-span * sps, span * sps + 1) / sps
    taps = np.zeros(len(n))
    for i, x in enumerate(n):
        if abs(x) < 1e-12:
            taps[i] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * x) - 1) < 1e-12:
            taps[i] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff)) +
                                              (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            taps[i] = (np.sin(np.pi * x * (1 - rolloff)) + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) / (
                np.pi * x * (1 - (4 * rolloff * x) ** 2))
    return taps * np.sqrt(sps / (taps ** 2).sum())


def shaped_payload(t, burst, offset):
    """Data symbols from t_sync on, burst["sps"] channel samples per symbol, at four times the channel rate."""
    fine_sps = burst["sps"] * OVERSAMPLE
    count = burst["symbols"]
    rng = np.random.default_rng(burst.get("seed", 1))
    symbols = rng.choice([-1.0, 1.0], count)
    impulses = np.zeros(count * fine_sps)
    impulses[::fine_sps] = symbols
    wave = np.convolve(impulses, rrc(burst["rolloff"], fine_sps), mode="full")
    lead = 8 * fine_sps
    first = int(np.searchsorted(t, 10 * N)) - lead
    out = np.zeros(len(t), dtype=complex)
    lo, hi = max(first, 0), min(first + len(wave), len(t))
    if hi > lo:
        out[lo:hi] = wave[lo - first:hi - first] * np.exp(2j * np.pi * offset / FS * t[lo:hi] + 1j * burst["phase"])
    return out


def channel_centre(channel, num_ch):
    return (channel if channel < num_ch // 2 else channel - num_ch) * 320e3


def burst_in_channel(frames, burst, channel, num_ch, taps):
    span = num_ch * 320e3
    offset = burst["freq"] - channel_centre(channel, num_ch)
    offset = (offset + span / 2) % span - span / 2
    if abs(offset) > 560e3:
        return None
    # Preamble and data at four times the channel rate, or up-chirps alone
    fine = np.zeros(frames * OVERSAMPLE, dtype=complex)
    t = np.arange(frames * OVERSAMPLE) / OVERSAMPLE - burst["start"]
    inside = (t >= 0) & (t < burst.get("chirps", 10) * N)
    tt = t[inside]
    chirp = np.floor(tt / N)
    u = tt - chirp * N
    theta = (u * u - N * u) / (4 * N)
    theta = np.where(chirp >= 8, -theta, theta)
    fine[inside] = np.exp(2j * np.pi * (theta + offset / FS * tt) + 1j * burst["phase"])
    if "chirps" in burst:
        pass
    elif "sps" in burst:
        # Root-raised-cosine BPSK after t_sync for the burst's whole length in symbols
        fine += shaped_payload(t, burst, offset)
    else:
        after = (t >= 10 * N) & (t < 10 * N + burst.get("tail", 1500))
        if after.any():
            rng = np.random.default_rng(burst.get("seed", 1))
            ta = t[after] - 10 * N
            symbols = rng.choice([-1.0, 1.0], int(ta.max() // 4) + 2)
            fine[after] = symbols[(ta // 4).astype(int)] * np.exp(
                2j * np.pi * offset / FS * t[after] + 1j * burst["phase"])
    filtered = np.convolve(fine, taps, mode="same")
    return burst["amp"] * filtered[::OVERSAMPLE]


def build(args, bursts):
    rng = np.random.default_rng(args.seed)
    frames = args.frames
    ring = (rng.standard_normal((args.num_ch, frames)) +
            1j * rng.standard_normal((args.num_ch, frames))) * args.sigma / math.sqrt(2)
    taps = lowpass()
    for burst in bursts:
        for channel in range(args.num_ch):
            part = burst_in_channel(frames, burst, channel, args.num_ch, taps)
            if part is not None:
                ring[channel] += part
    re = np.clip(np.floor(ring.real + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.floor(ring.imag + 0.5), -32768, 32767).astype(np.int64)
    return re + 1j * im


def check_truth(args, bursts, confs):
    """Every burst gives one confirmation at its owning channel, and nothing else appears."""
    span = args.num_ch * 320e3
    used = set()
    right = 0
    failures = 0
    tally = {}
    for burst in bursts:
        # Lone up-chirps are no preamble and must give no confirmation
        if "chirps" in burst:
            continue

        # Owner is the nearest centre, the lower channel on a tie
        best = None
        for channel in range(args.num_ch):
            offset = (burst["freq"] - channel_centre(channel, args.num_ch) + span / 2) % span - span / 2
            key = (round(abs(offset), 3), channel)
            if best is None or key < best[0]:
                best = (key, channel, offset)
        _, owner, offset = best
        tsync = burst["start"] + 10 * N
        # A burst exactly between two centres may go to either neighbour
        owners = {owner}
        if abs(abs(offset) - 160e3) < 1.0:
            owners.add((owner + (1 if offset > 0 else -1)) % args.num_ch)
        hits = [i for i, conf in enumerate(confs)
                if abs(acq_ref.s32(conf["frame"] - int(tsync)) + (conf["frac"] / 256.0) -
                       (tsync - int(tsync))) < 4 and abs(conf["ch"] - owner) % (args.num_ch - 1) <= 1]
        if args.match_freq:
            # Keep only confirmations near the burst's absolute frequency, so that neighbours'
            # bursts at the same t_sync are told apart
            hits = [i for i in hits if abs((channel_centre(confs[i]["ch"], args.num_ch) +
                                           acq_ref.s32(confs[i]["freq"]) / 2 ** 32 * FS - burst["freq"] +
                                           span / 2) % span - span / 2) < 20e3]
        # A burst marked passed_on must be passed on by the disable of its channel, and no other
        good = [i for i in hits if confs[i]["ch"] in owners and
                abs(((burst["freq"] - channel_centre(confs[i]["ch"], args.num_ch) + span / 2) % span - span / 2)
                    - acq_ref.s32(confs[i]["freq"]) / 2 ** 32 * FS) < args.freq_tol and
                bool(confs[i].get("disabled")) == bool(burst.get("passed_on"))]
        used.update(hits)
        label = burst.get("label", "")
        tally.setdefault(label, [0, 0])[0] += 1
        if len(hits) == 1 and len(good) == 1:
            right += 1
            tally[label][1] += 1
            conf = confs[good[0]]
            true_offset = (burst["freq"] - channel_centre(conf["ch"], args.num_ch) + span / 2) % span - span / 2
            print("  burst at %.1f kHz, t_sync %.2f: channel %d, offset error %.1f Hz, t_sync error %.3f%s" %
                  (burst["freq"] / 1e3, tsync, conf["ch"],
                   acq_ref.s32(conf["freq"]) / 2 ** 32 * FS - true_offset,
                   conf["frame"] + conf["frac"] / 256.0 - tsync,
                   ", passed on by a disable" if conf.get("disabled") else ""))
        else:
            failures += 1
            print("  burst at %.1f kHz, t_sync %.2f: expected one confirmation on channel %d at %.1f kHz, "
                  "found %d near it (%d right)" % (burst["freq"] / 1e3, tsync, owner, offset / 1e3,
                                                  len(hits), len(good)))
    stray = 0
    for i, conf in enumerate(confs):
        if i not in used:
            stray += 1
            print("  confirmation not from any burst: channel %d t_sync %d offset %.1f kHz" %
                  (conf["ch"], conf["frame"], acq_ref.s32(conf["freq"]) / 2 ** 32 * FS / 1e3))
    if len(tally) > 1:
        for label, (count, matched) in tally.items():
            print("  %s: %d of %d bursts right" % (label, matched, count))
    return right, failures, stray


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--num-ch", type=int, default=32)
    parser.add_argument("--acq-n", type=int, default=512)
    parser.add_argument("--frames", type=int, default=7000)
    parser.add_argument("--sigma", type=float, default=400.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--freq-tol", type=float, default=700.0)
    parser.add_argument("--match-freq", action="store_true",
                        help="match confirmations to bursts by absolute frequency as well")
    parser.add_argument("--report-only", action="store_true",
                        help="report the scene check without failing on it")
    parser.add_argument("--scene", help="JSON scene: num_ch, frames, sigma, seed and bursts")
    parser.add_argument("--bursts", default="[]",
                        help="JSON list of {freq, start, amp, phase}, freq relative to the band centre")
    args = parser.parse_args()

    bursts = json.loads(args.bursts)
    if args.scene:
        with open(args.scene, encoding="utf-8") as handle:
            scene = json.load(handle)
        args.num_ch = scene["num_ch"]
        args.frames = scene["frames"]
        args.sigma = scene["sigma"]
        args.seed = scene["seed"]
        bursts = scene["bursts"]
        enables = scene.get("enables", [])
        args.freq_tol = scene.get("freq_tol", args.freq_tol)
    else:
        enables = []
    ring = build(args, bursts)
    os.makedirs(args.out, exist_ok=True)

    # Channel samples, one frame after another
    with open(os.path.join(args.out, "ring.hex"), "w", encoding="ascii") as handle:
        for frame in range(args.frames):
            for channel in range(args.num_ch):
                value = ring[channel, frame]
                handle.write("%08x\n" % (((int(value.imag) & 0xFFFF) << 16) | (int(value.real) & 0xFFFF)))

    # Channel enables, each applied from the frame given
    with open(os.path.join(args.out, "enable.txt"), "w", encoding="ascii") as handle:
        for frame, mask in enables:
            handle.write("%d %x\n" % (frame, mask))

    # Reference confirmations for every grid point inside the case
    acq = acq_ref.Acq(args.num_ch, args.acq_n)
    grid = args.acq_n - 1
    sweeps = 0
    applied = 0
    while grid < args.frames:
        while applied < len(enables) and enables[applied][0] <= grid:
            acq.set_enable(enables[applied][1])
            applied += 1
        acq.sweep(ring, grid)
        grid += args.acq_n // 2
        sweeps += 1
    with open(os.path.join(args.out, "expected.txt"), "w", encoding="ascii") as handle:
        handle.write("%d %d %d\n" % (len(acq.confs), acq.dups, sweeps))
        for conf in acq.confs:
            handle.write("%d %d %d %d %d %d\n" % (conf["ch"], conf["frame"], conf["frac"],
                                                  conf["freq"], conf["metric"], conf.get("disabled", 0)))
    right, failures, stray = check_truth(args, bursts, acq.confs)
    print("case %s: %d frames, %d sweeps, %d confirmations, %d duplicates" %
          (args.out, args.frames, sweeps, len(acq.confs), acq.dups))
    for conf in acq.confs:
        print("  ch %2d  t_sync %d + %d/256  offset %.1f Hz  metric %d%s" %
              (conf["ch"], conf["frame"], conf["frac"],
               acq_ref.s32(conf["freq"]) / 2 ** 32 * FS, conf["metric"],
               "  passed on by a disable" if conf.get("disabled") else ""))
    preambles = sum(1 for burst in bursts if "chirps" not in burst)
    verdict = "  FAIL  " if failures + stray and not args.report_only else ""
    print(verdict + "reference against the scene: %d of %d bursts right, %d confirmations of no burst" %
          (right, preambles, stray))
    print("%d passed, %d failed" % (right, failures + stray))
    return 1 if failures + stray and not args.report_only else 0


if __name__ == "__main__":
    sys.exit(main())
