#!/usr/bin/env python3
"""Full-load acquisition scene writer"""

import argparse
import json
import sys

import numpy as np

N = 512
PREAMBLE = 10 * N
LEAD = 600
SYMBOLS = 375
GAP = 400
SIGMA = 400.0


def related(a, b, span):
    """Bursts that the release rules could take for one burst or its image, with margins."""
    dt = abs(a["start"] - b["start"])
    df = abs((a["freq"] - b["freq"] + span / 2) % span - span / 2)
    same = (dt <= 80 or abs(dt - N) <= 80) and df <= 4e3
    half = abs(dt - N / 2) <= 80 and abs(df - 160e3) <= 4e3
    full = dt <= 80 and abs(df - 320e3) <= 4e3
    return same or half or full


def neighbours(a, b, num_ch):
    return (a["ch"] - b["ch"]) % num_ch in (0, 1, num_ch - 1)


def centre(channel, num_ch):
    return (channel if channel < num_ch // 2 else channel - num_ch) * 320e3


def round_bursts(rng, kind, base, amp, num_ch, seed):
    """Two bursts on every channel, one near -80 kHz and one near +80 kHz."""
    span = num_ch * 320e3
    stagger = rng.uniform(120, 170)
    bursts = []
    for c in range(num_ch):
        # Redraw a channel whose bursts would relate to a neighbour's
        for attempt in range(200):
            pair = []
            for side in (-1, 1):
                if kind == "staggered":
                    start = base + (c % 2) * stagger + rng.uniform(-15, 15) + (side > 0) * rng.uniform(0, 20)
                    offset = side * 80e3 + rng.uniform(-5e3, 5e3)
                elif kind == "aligned":
                    # Shift even channels up and odd ones down, so that no neighbours are 320 kHz apart
                    start = base + rng.uniform(0, 4)
                    offset = side * 80e3 + (1 if c % 2 == 0 else -1) * rng.uniform(3e3, 8e3)
                elif kind == "same t_sync":
                    start = base
                    offset = side * 80e3
                else:
                    start = base + (c % 2) * N / 2
                    offset = side * 80e3
                pair.append({"ch": c, "freq": centre(c, num_ch) + offset, "start": round(start * 4) / 4})
            if kind not in ("staggered", "aligned") or not any(
                    related(a, b, span) for a in pair for b in bursts + pair[:1]
                    if a is not b and neighbours(a, b, num_ch)):
                break
        else:
            raise RuntimeError("no draw of channel %d without related bursts" % c)
        bursts += pair

    # Payload, phase and amplitude
    for burst in bursts:
        seed += 1
        burst.update({"amp": amp, "phase": float(rng.uniform(0, 2 * np.pi)), "seed": seed, "sps": 4,
                      "rolloff": 0.25 if seed % 2 else 0.35, "symbols": SYMBOLS})
        burst["label"] = "%s, %+d dB" % (kind, round(20 * np.log10(amp / SIGMA)))
        del burst["ch"]
    return bursts, seed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--num-ch", type=int, default=32)
    parser.add_argument("--seed", type=int, default=41)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    bursts = []
    seed = 1000
    base = LEAD
    rounds = [(snr, kind) for snr in (12, -6) for kind in ("staggered", "same t_sync", "half chirp")]
    rounds += [(12, "aligned"), (-6, "aligned")]
    for snr, kind in rounds:
        amp = SIGMA * 10 ** (snr / 20)
        found, seed = round_bursts(rng, kind, base, amp, args.num_ch, seed)
        bursts += found
        print("busy scene: %-11s round at %+3d dB, %d bursts from frame %d" % (kind, snr, len(found), base))
        base = int(max(burst["start"] for burst in found)) + PREAMBLE + SYMBOLS * 4 + GAP

    scene = {"num_ch": args.num_ch, "frames": base, "sigma": SIGMA, "seed": args.seed, "bursts": bursts}
    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(scene, handle, indent=1)
    print("busy scene: %d bursts over %d frames in %s" % (len(bursts), base, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
