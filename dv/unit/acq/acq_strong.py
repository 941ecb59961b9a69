#!/usr/bin/env python3
"""Strong isolated bursts after long noise, through the model's filter bank and acquisition."""

import argparse
import math
import os
import subprocess
import sys

import numpy as np

from acq_scene import FS, N

SIGMA = 1000.0
TSYNC_FIRST = 9000.0
TSYNC_LAST = 12000.0
T_TOL = 2.0
F_TOL = 312.5
SLIP_TOL = 64
KINDS = ["right", "right and another", "off in frequency", "late by a chirp", "early by a chirp",
         "off in time", "missing"]


def s32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & (1 << 31) else value


def input_start(tsync, num_ch):
    """First input sample of a preamble whose t_sync falls at a given channel frame."""
    return (tsync - 11.0 - 1.0 / num_ch) * (num_ch / 2) - 10 * N * (num_ch / 2)


def draw_scene(seed, num_ch, acq_n):
    """One burst on every channel of one parity, so that every burst has quiet neighbours."""
    rng = np.random.default_rng(seed)
    parity = seed & 1
    bursts = []
    for channel in range(parity, num_ch, 2):
        bursts.append({
            "channel": channel,
            "offset": float(rng.uniform(-45e3, 45e3)),
            "tsync": float(rng.uniform(TSYNC_FIRST, TSYNC_LAST)),
            "snr": float(rng.uniform(10.0, 20.0)),
            "phase": float(rng.uniform(0.0, 2 * math.pi)),
        })
    frames = int(TSYNC_LAST) + N + N // 2 + 3 * acq_n // 2 + 64 + 600
    return bursts, frames


def run_scene(args, seed, workdir):
    bursts, frames = draw_scene(seed, args.num_ch, args.acq_n)
    scene = os.path.join(workdir, "scene.txt")
    confs_path = os.path.join(workdir, "model.txt")
    with open(scene, "w", encoding="ascii") as handle:
        handle.write("config %d %d %d\nseed %d\nnoise %.1f\nframes %d\n" %
                     (args.num_ch, args.acq_n, args.prototype, seed, SIGMA, frames))
        for burst in bursts:
            handle.write("burst %d %.3f %.4f %.3f %.5f\n" % (
                burst["channel"], burst["offset"], input_start(burst["tsync"], args.num_ch),
                burst["snr"], burst["phase"]))
    subprocess.run([args.runner, scene, confs_path], check=True)
    confs = []
    with open(confs_path, encoding="ascii") as handle:
        handle.readline()
        for line in handle:
            ch, frame, frac, freq = (int(v) for v in line.split()[:4])
            confs.append({"ch": ch, "tsync": frame + frac / 256.0, "freq": s32(freq) / 2 ** 32 * FS})
    return bursts, confs


def conf_kind(dt, df):
    if abs(dt) <= T_TOL:
        return "right" if abs(df) <= F_TOL else "off in frequency"
    if abs(dt - N) <= SLIP_TOL:
        return "late by a chirp"
    if abs(dt + N) <= SLIP_TOL:
        return "early by a chirp"
    return "off in time"


def score_scene(bursts, confs):
    """Outcome of every burst from the confirmations of its own channel, and the others left over."""
    used = set()
    outcomes = []
    for burst in bursts:
        near = []
        for index, conf in enumerate(confs):
            dt = conf["tsync"] - burst["tsync"]
            if conf["ch"] == burst["channel"] and abs(dt) <= 1.5 * N:
                near.append((conf_kind(dt, conf["freq"] - burst["offset"]), conf))
                used.add(index)
        kinds = [kind for kind, _ in near]
        if not near:
            kind = "missing"
        elif kinds == ["right"]:
            kind = "right"
        elif "right" in kinds:
            kind = "right and another"
        else:
            kind = min(kinds, key=KINDS.index)
        outcomes.append((burst, kind, near))
    stray = [conf for index, conf in enumerate(confs) if index not in used]
    return outcomes, stray


def centre(channel, num_ch):
    return (channel if channel < num_ch // 2 else channel - num_ch) * 320e3


def stray_relation(conf, bursts, num_ch):
    """Nearest burst of the channel or a neighbour in time, with the distance in frequency across the band."""
    span = num_ch * 320e3
    best = None
    for burst in bursts:
        if (conf["ch"] - burst["channel"]) % num_ch not in (0, 1, num_ch - 1):
            continue
        dt = conf["tsync"] - burst["tsync"]
        df = (centre(conf["ch"], num_ch) + conf["freq"] - centre(burst["channel"], num_ch) - burst["offset"] +
              span / 2) % span - span / 2
        if best is None or abs(dt) < abs(best[1]):
            best = (burst, dt, df)
    return best


def on_chirp_line(dt, df):
    """A time and frequency shift along the chirp's slope of 625 Hz per frame, modulo 320 kHz."""
    slope = 320e3 / N
    return any(abs((df + sign * slope * dt + 160e3) % 320e3 - 160e3) < 5e3 for sign in (-1, 1))


def stray_text(conf, bursts, seed, num_ch):
    text = "channel %d at t_sync %.2f, offset %+.1f Hz, scene seed %d" % (
        conf["ch"], conf["tsync"], conf["freq"], seed)
    best = stray_relation(conf, bursts, num_ch)
    if best is not None:
        text += ", %+.1f frames and %+.1f kHz from the burst of channel %d (%.1f dB)" % (
            best[1], best[2] / 1e3, best[0]["channel"], best[0]["snr"])
    return text


def describe(burst, seed, args):
    return ("channel %d, offset %+.1f Hz, t_sync %.2f, %.1f dB, phase %.3f rad, s0 %.1f frames, "
            "scene seed %d (NUM_CH %d, ACQ_N %d, prototype %d)" % (
                burst["channel"], burst["offset"], burst["tsync"], burst["snr"], burst["phase"],
                (burst["tsync"] - 10 * N) % N, seed, args.num_ch, args.acq_n, args.prototype))


def seen_text(near):
    if not near:
        return "no confirmation on the channel within 1.5 chirps"
    return "; ".join("%s at t_sync %.2f, offset %+.1f Hz" % (kind, conf["tsync"], conf["freq"])
                     for kind, conf in near)


def replay(args, seed):
    bursts, confs = run_scene(args, seed, args.out)
    outcomes, stray = score_scene(bursts, confs)
    for burst, kind, near in outcomes:
        print("acq-strong: %s: %s. Seen: %s" % (describe(burst, seed, args), kind, seen_text(near)))
    for conf in stray:
        print("acq-strong: confirmation of no burst on %s" % stray_text(conf, bursts, seed, args.num_ch))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--runner", required=True, help="acq_strong_run from the model build")
    parser.add_argument("--num-ch", type=int, default=32)
    parser.add_argument("--acq-n", type=int, default=512)
    parser.add_argument("--prototype", type=int, default=0, choices=[0, 1])
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=3, help="cases to list for each kind of miss")
    parser.add_argument("--replay", type=int, help="run the scene of this seed alone and list it")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.replay is not None:
        return replay(args, args.replay)

    # Run scenes until enough bursts are placed
    per_scene = args.num_ch // 2
    scenes = (args.bursts + per_scene - 1) // per_scene
    label = "NUM_CH %d, ACQ_N %d, prototype %d" % (args.num_ch, args.acq_n, args.prototype)
    print("acq-strong: %s, %d scenes of %d bursts at 10 to 20 dB within 45 kHz of the centre, "
          "t_sync from frame %d to %d" % (label, scenes, per_scene, TSYNC_FIRST, TSYNC_LAST), flush=True)
    counts = dict.fromkeys(KINDS, 0)
    cases = {kind: [] for kind in KINDS}
    stray_total = 0
    stray_beside = 0
    stray_line = 0
    stray_cases = []
    t_err, f_err = [], []
    phase_total = [0] * 8
    phase_lost = [0] * 8
    for scene in range(scenes):
        seed = args.seed * 100000 + scene
        bursts, confs = run_scene(args, seed, args.out)
        outcomes, stray = score_scene(bursts, confs)
        for burst, kind, near in outcomes:
            counts[kind] += 1
            part = int(((burst["tsync"] - 10 * N) % N) * 8 // N)
            phase_total[part] += 1
            if kind == "right":
                t_err.append(near[0][1]["tsync"] - burst["tsync"])
                f_err.append(near[0][1]["freq"] - burst["offset"])
            else:
                phase_lost[part] += 1
                if len(cases[kind]) < args.cases:
                    cases[kind].append((burst, seed, near))
        stray_total += len(stray)
        for conf in stray:
            best = stray_relation(conf, bursts, args.num_ch)
            if best is not None and abs(best[1]) <= 1.5 * N:
                stray_beside += 1
                stray_line += on_chirp_line(best[1], best[2])
            if len(stray_cases) < 2 * args.cases:
                stray_cases.append(stray_text(conf, bursts, seed, args.num_ch))
        if (scene + 1) % 25 == 0 or scene + 1 == scenes:
            print("acq-strong: %d scenes, %d bursts, %d right, %d confirmations of no burst" %
                  (scene + 1, sum(counts.values()), counts["right"], stray_total), flush=True)

    # Report the outcomes, the misses by preamble phase and the cases to replay
    total = sum(counts.values())
    lines = ["acq-strong: %s: %.2f %% right (%d of %d bursts)" %
             (label, 100.0 * counts["right"] / total, counts["right"], total)]
    lines.append("acq-strong: %s: " % label + ", ".join(
        "%s %d" % (kind, counts[kind]) for kind in KINDS[1:]) +
        ", confirmations of no burst %d (%d of them within 1.5 chirps of a burst next to them, "
        "%d of those on its chirp line modulo 320 kHz)" % (stray_total, stray_beside, stray_line))
    lines.append("acq-strong: %s: misses by preamble start modulo the chirp (frames): " % label + ", ".join(
        "%d..%d %d/%d" % (part * N // 8, (part + 1) * N // 8, phase_lost[part], phase_total[part])
        for part in range(8)))
    if t_err:
        lines.append("acq-strong: %s: right bursts, t_sync error rms %.3f frames, offset error rms %.1f Hz, "
                     "largest %.1f Hz" % (label, math.sqrt(np.mean(np.square(t_err))),
                                           math.sqrt(np.mean(np.square(f_err))), np.abs(f_err).max()))
    for kind in KINDS[1:]:
        for burst, seed, near in cases[kind]:
            lines.append("acq-strong: case %s: %s. Expected one confirmation at t_sync %.2f, offset %+.1f Hz. "
                         "Seen: %s" % (kind, describe(burst, seed, args), burst["tsync"], burst["offset"],
                                       seen_text(near)))
    for text in stray_cases:
        lines.append("acq-strong: case no burst: %s" % text)
    print("\n".join(lines))
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
