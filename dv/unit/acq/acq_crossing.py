#!/usr/bin/env python3
"""Late-phase strong burst scene writer"""

import argparse
import json
import sys

import numpy as np

N = 512
SIGMA = 400.0
BIN = 625.0
FRAMES = 15500
ROUNDS = (1024, 7680)


def centre(channel, num_ch):
    return (channel if channel < num_ch // 2 else channel - num_ch) * 320e3


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--num-ch", type=int, default=32)
    parser.add_argument("--seed", type=int, default=63)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    bursts = []
    for base in ROUNDS:
        for channel in range(0, args.num_ch, 2):
            # Start 0.78 to 0.87 chirp into the reference period
            phase = rng.uniform(0.78, 0.87) * N

            # Draw an offset within +/-46 kHz that puts tone B between two bins of the window
            step = int(rng.integers(-72, 72))
            offset = BIN * (step + phase + rng.uniform(0.3, 0.7)) - BIN * int(phase)
            snr = rng.uniform(10, 20)
            bursts.append({"freq": round(centre(channel, args.num_ch) + offset, 1), "start": round(base + phase, 2),
                           "amp": round(SIGMA * 10 ** (snr / 20), 1), "phase": round(float(rng.uniform(0, 6.28)), 2),
                           "seed": 200 + len(bursts), "tail": 1000})
        print("crossing scene: round from frame %d, %d bursts on the even channels" % (base, args.num_ch // 2))

    # Disable the odd channels, so that only the owners confirm
    even = sum(1 << channel for channel in range(0, args.num_ch, 2))
    scene = {"num_ch": args.num_ch, "frames": FRAMES, "sigma": SIGMA, "seed": args.seed, "freq_tol": BIN / 2,
             "enables": [[0, even]], "bursts": bursts}
    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(scene, handle, indent=1)
    print("crossing scene: %d bursts over %d frames in %s" % (len(bursts), FRAMES, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
