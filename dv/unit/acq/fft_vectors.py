#!/usr/bin/env python3
"""Write random FFT input blocks and their expected outputs for tb_acq_fft."""

import argparse
import os

import numpy as np

import acq_ref


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--acq-n", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    m = args.acq_n
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    mask = (1 << 18) - 1
    with open(os.path.join(args.out, "fft_in.hex"), "w", encoding="ascii") as fin, \
            open(os.path.join(args.out, "fft_out.hex"), "w", encoding="ascii") as fout:
        for block in range(args.blocks):
            # Mix full-scale noise with a tone so both paths of every butterfly are exercised
            scale = 46000 if block % 2 else 3000
            re = rng.integers(-scale, scale + 1, m)
            im = rng.integers(-scale, scale + 1, m)
            if block % 4 == 2:
                n = np.arange(m)
                tone = 20000 * np.exp(2j * np.pi * rng.uniform(0, m) * n / m)
                re = np.round(tone.real).astype(np.int64)
                im = np.round(tone.imag).astype(np.int64)
            for r, i in zip(re, im):
                fin.write("%09x\n" % (((int(i) & mask) << 18) | (int(r) & mask)))
            out_re, out_im = acq_ref.fft(re.astype(np.int64), im.astype(np.int64))
            bits = m.bit_length() - 1
            for n in range(m):
                k = acq_ref.bitrev(n, bits)
                fout.write("%09x\n" % (((int(out_im[k]) & mask) << 18) | (int(out_re[k]) & mask)))
    print("wrote %d blocks of %d points to %s" % (args.blocks, m, args.out))


if __name__ == "__main__":
    main()
