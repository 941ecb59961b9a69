#!/usr/bin/env python3
"""Detection and false-alarm run of the acquisition unit: scene and score."""

import argparse
import math
import os
import sys

import numpy as np

from acq_case import channel_centre, lowpass
from acq_scene import FS, N

OVERSAMPLE = 4
AMPLITUDE = 400.0
SLOT = 11 * N
T_TOL = 4.0
F_TOL = 700.0


def s32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & (1 << 31) else value


def wrap_offset(freq, channel, num_ch):
    span = num_ch * 320e3
    return (freq - channel_centre(channel, num_ch) + span / 2) % span - span / 2


def burst_span(burst, offset, taps):
    """Filtered channel samples of one burst seen at an offset from a channel centre."""
    first = int(math.floor(burst["start"])) - 32
    last = int(math.ceil(burst["start"])) + 10 * N + burst["tail"] + 32
    t = np.arange(first * OVERSAMPLE, last * OVERSAMPLE) / OVERSAMPLE - burst["start"]
    fine = np.zeros(len(t), dtype=complex)

    # Up and down chirps
    inside = (t >= 0) & (t < 10 * N)
    tt = t[inside]
    chirp = np.floor(tt / N)
    u = tt - chirp * N
    theta = (u * u - N * u) / (4 * N)
    theta = np.where(chirp >= 8, -theta, theta)
    fine[inside] = np.exp(2j * np.pi * (theta + offset / FS * tt) + 1j * burst["phase"])

    # BPSK data at four channel samples per symbol
    after = (t >= 10 * N) & (t < 10 * N + burst["tail"])
    if after.any():
        rng = np.random.default_rng(burst["seed"])
        ta = t[after] - 10 * N
        symbols = rng.choice([-1.0, 1.0], int(ta.max() // 4) + 2)
        fine[after] = symbols[(ta // 4).astype(int)] * np.exp(
            2j * np.pi * offset / FS * t[after] + 1j * burst["phase"])
    return first, burst["amp"] * decimate(fine, taps)


def decimate(fine, taps):
    """Every fourth sample of np.convolve(fine, taps, "same") for 96 taps, by polyphase parts."""
    count = len(fine) // OVERSAMPLE
    padded = np.concatenate([np.zeros(48), fine, np.zeros(48)])
    out = np.zeros(count, dtype=complex)
    for r in range(OVERSAMPLE):
        out += np.convolve(padded[3 - r::OVERSAMPLE], taps[r::OVERSAMPLE])[23:23 + count]
    return out


def draw_bursts(args):
    """Bursts in slots of 11 chirps after the noise-only part."""
    rng = np.random.default_rng(args.seed)
    h = args.acq_n // 2
    noise_frames = args.acq_n + (args.windows // args.num_ch) * h
    bursts = []
    slot = 0
    while len(bursts) < args.preambles:
        base = noise_frames + slot * SLOT
        for channel in range(args.num_ch):
            if len(bursts) == args.preambles:
                break
            if args.phases == 2 and channel % 2 != slot % 2:
                continue
            place = rng.uniform(-112e3, 112e3)
            doppler = rng.uniform(-48e3, 48e3)
            bursts.append({
                "channel": channel,
                "freq": channel_centre(channel, args.num_ch) + place + doppler,
                "offset": place + doppler,
                "start": base + rng.uniform(0, N),
                "amp": AMPLITUDE * 10 ** (args.gain / 20),
                "phase": rng.uniform(0, 2 * math.pi),
                "tail": int(rng.integers(0, 1025)),
                "seed": int(rng.integers(1 << 30)),
            })
        slot += 1
    frames = noise_frames + slot * SLOT + 4 * args.acq_n
    return bursts, noise_frames, frames


def scene(args):
    bursts, noise_frames, frames = draw_bursts(args)
    sigma = AMPLITUDE * 10 ** ((args.gain - args.snr) / 20)
    taps = lowpass()
    os.makedirs(args.out, exist_ok=True)
    print("acq-detect: %d preambles at %.1f dB SNR per channel sample on %d channels, noise %.1f per rail, "
          "%d noise-only frames first, %d frames in all" % (len(bursts), args.snr, args.num_ch,
                                                          sigma / math.sqrt(2), noise_frames, frames))

    # Add every burst to its own channel and to the neighbours that see it
    signal = np.zeros((frames, args.num_ch), dtype=np.complex64)
    for index, burst in enumerate(bursts):
        for channel in range(args.num_ch):
            offset = wrap_offset(burst["freq"], channel, args.num_ch)
            if abs(offset) > 560e3:
                continue
            first, part = burst_span(burst, offset, taps)
            signal[first:first + len(part), channel] += part.astype(np.complex64)
        if (index + 1) % 500 == 0:
            print("acq-detect: %d bursts placed" % (index + 1), flush=True)

    # Add noise, quantize and write big-endian words {Q, I} in frame order
    rng = np.random.default_rng(args.seed + 1)
    with open(os.path.join(args.out, "ring.bin"), "wb") as handle:
        for first in range(0, frames, 65536):
            block = signal[first:first + 65536]
            noise = (rng.standard_normal(block.shape) + 1j * rng.standard_normal(block.shape)) * (
                sigma / math.sqrt(2))
            total = block + noise
            re = np.clip(np.floor(total.real + 0.5), -32768, 32767).astype(np.int64) & 0xFFFF
            im = np.clip(np.floor(total.imag + 0.5), -32768, 32767).astype(np.int64) & 0xFFFF
            handle.write(((im << 16) | re).astype(">u4").tobytes())

    # Keep the truth for the score
    with open(os.path.join(args.out, "bursts.txt"), "w", encoding="ascii") as handle:
        handle.write("%d %d %d %d %d\n" % (args.num_ch, args.acq_n, noise_frames, frames, len(bursts)))
        for burst in bursts:
            handle.write("%d %.6f %.3f %.6f\n" % (burst["channel"], burst["start"], burst["offset"],
                                                 burst["freq"]))
    with open(os.path.join(args.out, "frames.txt"), "w", encoding="ascii") as handle:
        handle.write("%d\n" % frames)
    print("acq-detect: scene written to %s" % args.out)
    return 0


def read_confs(path):
    with open(path, encoding="ascii") as handle:
        head = handle.readline().split()
        confs = []
        for line in handle:
            # The model also marks confirmations passed on by a disable, which this scene never has
            ch, frame, frac, freq, metric = (int(v) for v in line.split()[:5])
            confs.append({"ch": ch, "frame": frame, "frac": frac, "freq": freq & 0xFFFFFFFF,
                          "metric": metric})
    return int(head[0]), int(head[1]), confs


RANK = ["detected", "wrong channel", "inaccurate", "ambiguity image", "chirp slip"]


def relation(t_err, f_err, owned):
    """How a confirmation relates to a burst, or None."""
    if abs(t_err) < T_TOL and abs(f_err) < F_TOL:
        return "detected" if owned else "wrong channel"
    if abs(t_err) < 64 and abs(f_err) < 3e3:
        return "inaccurate"
    if (abs(abs(t_err) - N / 2) < 64 and abs(abs(f_err) - 160e3) < 3e3) or (
            abs(t_err) < 64 and abs(abs(f_err) - 320e3) < 3e3):
        return "ambiguity image"
    if abs(f_err) < 3e3 and abs(abs(t_err) - N) < 64:
        return "chirp slip"
    return None


def owners(burst_offset, channel, num_ch):
    """Channels that may own a burst: the nearest centre, and its neighbour within 1 kHz of the edge."""
    allowed = {channel}
    if abs(burst_offset) > 159e3:
        allowed.add((channel + (1 if burst_offset > 0 else -1)) % num_ch)
    return allowed


def score(args):
    with open(os.path.join(args.out, "bursts.txt"), encoding="ascii") as handle:
        num_ch, acq_n, noise_frames, frames, count = (int(v) for v in handle.readline().split())
        bursts = []
        for line in handle:
            ch, start, offset, freq = line.split()
            bursts.append({"channel": int(ch), "start": float(start), "offset": float(offset),
                           "freq": float(freq)})
    h = acq_n // 2
    failures = 0

    # Compare the RTL with the reference model, confirmation by confirmation
    model_count, model_dups, model = read_confs(os.path.join(args.out, "model.txt"))
    if args.model_only:
        rtl_count, rtl_dups, rtl = model_count, model_dups, model
        print("acq-detect: reference model alone, %d confirmations and %d duplicate events" %
              (model_count, model_dups))
    else:
        rtl_count, rtl_dups, rtl = read_confs(os.path.join(args.out, "rtl.txt"))
    differ = sum(1 for a, b in zip(rtl, model) if a != b) + abs(len(rtl) - len(model))
    if not args.model_only:
        print("acq-detect: RTL %d confirmations and %d duplicate events, reference model %d and %d, "
              "%d confirmations differ" % (rtl_count, rtl_dups, model_count, model_dups, differ))
    if differ or rtl_dups != model_dups:
        failures += 1
        print("  FAIL  RTL against the reference model: %d confirmations differ, duplicate events %d and %d" %
              (differ, rtl_dups, model_dups))
        for index, (a, b) in enumerate(zip(rtl, model)):
            if a != b:
                print("acq-detect: first difference at confirmation %d: RTL %s, model %s" % (index, a, b))
                break

    # Attribute each confirmation to the burst it fits best
    relations = [[] for _ in bursts]
    good_errors = [None] * len(bursts)
    unattributed = 0
    by_channel = [[] for _ in range(num_ch)]
    for index, burst in enumerate(bursts):
        for step in (-1, 0, 1):
            by_channel[(burst["channel"] + step) % num_ch].append(index)
    for conf in rtl:
        best = None
        for index in by_channel[conf["ch"]]:
            burst = bursts[index]
            tsync = burst["start"] + 10 * N
            t_err = s32(conf["frame"] - int(math.floor(tsync))) + conf["frac"] / 256.0 - (tsync - math.floor(tsync))
            if abs(t_err) > 1.5 * N:
                continue
            f_err = wrap_offset(burst["freq"], conf["ch"], num_ch)
            f_err = s32(conf["freq"]) / 2 ** 32 * FS - f_err
            kind = relation(t_err, f_err, conf["ch"] in owners(burst["offset"], burst["channel"], num_ch))
            if kind is not None and (best is None or RANK.index(kind) < RANK.index(best[0])):
                best = (kind, index, t_err, f_err)
        if best is None:
            unattributed += 1
            continue
        relations[best[1]].append(best[0])
        if best[0] == "detected":
            good_errors[best[1]] = (best[2], best[3])
    outcome = []
    for index, burst in enumerate(bursts):
        kinds = relations[index]
        if kinds == ["detected"]:
            kind = "detected"
        elif not kinds:
            kind = "no confirmation"
        elif "detected" in kinds:
            kind = "extra confirmation"
        else:
            kind = min(kinds, key=RANK.index)
        outcome.append((burst, kind, good_errors[index]))

    # Detection, misses by outcome, offset and timing phase
    detected = [o for o in outcome if o[1] == "detected"]
    misses = [o for o in outcome if o[1] != "detected"]
    rate = len(detected) / len(bursts)
    print("acq-detect: detection %.2f %% (%d of %d preambles), target at least 99 %%" %
          (100 * rate, len(detected), len(bursts)))
    kinds = {}
    for _, kind, _ in misses:
        kinds[kind] = kinds.get(kind, 0) + 1
    print("acq-detect: misses by outcome at the confirmation port: " +
          (", ".join("%s %d" % item for item in sorted(kinds.items())) or "none"))
    edges = np.linspace(-160e3, 160e3, 9)
    line = []
    for lo, hi in zip(edges[:-1], edges[1:]):
        total = sum(1 for o in outcome if lo <= o[0]["offset"] < hi)
        lost = sum(1 for o in misses if lo <= o[0]["offset"] < hi)
        line.append("%+d..%+d kHz %d/%d" % (lo / 1e3, hi / 1e3, lost, total))
    print("acq-detect: misses by offset: " + ", ".join(line))
    line = []
    for part in range(8):
        lo, hi = part * N / 8, (part + 1) * N / 8
        total = sum(1 for o in outcome if lo <= o[0]["start"] % N < hi)
        lost = sum(1 for o in misses if lo <= o[0]["start"] % N < hi)
        line.append("%d..%d %d/%d" % (lo, hi, lost, total))
    print("acq-detect: misses by preamble start modulo the chirp (frames): " + ", ".join(line))
    line = []
    for part in range(4):
        lo, hi = part * h / 4, (part + 1) * h / 4
        total = sum(1 for o in outcome if lo <= (o[0]["start"] - (acq_n - 1)) % h < hi)
        lost = sum(1 for o in misses if lo <= (o[0]["start"] - (acq_n - 1)) % h < hi)
        line.append("%d..%d %d/%d" % (lo, hi, lost, total))
    print("acq-detect: misses by preamble start against the window grid (frames): " + ", ".join(line))
    for burst, kind, _ in misses[:args.list]:
        print("acq-detect:   missed ch %d start %.2f offset %.1f kHz: %s" %
              (burst["channel"], burst["start"], burst["offset"] / 1e3, kind))
    if detected:
        t_err = np.array([o[2][0] for o in detected])
        f_err = np.array([o[2][1] for o in detected])
        print("acq-detect: t_sync error rms %.3f frames, offset error rms %.1f Hz, largest %.1f Hz" %
              (math.sqrt((t_err ** 2).mean()), math.sqrt((f_err ** 2).mean()), np.abs(f_err).max()))

    # False alarms in the noise-only part, and confirmations of no burst in the traffic
    windows = ((noise_frames - acq_n) // h + 1) * num_ch
    alarms = [c for c in rtl if s32(c["frame"] - noise_frames) < N]
    others = unattributed - len(alarms)
    print("acq-detect: false alarms %d in %d noise-only windows, target at most 1 per 10000" %
          (len(alarms), windows))
    print("acq-detect: confirmations of no burst during the traffic: %d" % others)

    # Score each target as a check of its own
    if rate < 0.99:
        failures += 1
        print("  FAIL  detection below 99 %%: %.2f %%" % (100 * rate))
    if len(alarms) * 10000 > windows:
        failures += 1
        print("  FAIL  false alarms above 1 per 10000 windows: %d in %d" % (len(alarms), windows))
    print("%d passed, %d failed" % (3 - failures, failures))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["scene", "score"])
    parser.add_argument("--out", required=True)
    parser.add_argument("--num-ch", type=int, default=32)
    parser.add_argument("--acq-n", type=int, default=512)
    parser.add_argument("--preambles", type=int, default=2000)
    parser.add_argument("--windows", type=int, default=10000)
    parser.add_argument("--snr", type=float, default=-12.0)
    parser.add_argument("--gain", type=float, default=0.0,
                        help="level of bursts and noise in dB against the default input level")
    parser.add_argument("--phases", type=int, default=2, choices=[1, 2],
                        help="2 keeps the preambles of neighbouring channels apart in time")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", type=int, default=40, help="misses to list one by one")
    parser.add_argument("--model-only", action="store_true",
                        help="score the reference model's confirmations, with no RTL run")
    args = parser.parse_args()
    return scene(args) if args.step == "scene" else score(args)


if __name__ == "__main__":
    sys.exit(main())
