#!/usr/bin/env python3
"""Channel-rate test scenes for the acquisition testbench."""

import math

import numpy as np

N = 512
FS = 640e3


def preamble(num, start, freq_hz, amp, phase=0.0):
    """Complex preamble samples at frames 0..num-1 for a burst whose preamble
    begins at fractional frame start."""
    t = np.arange(num) - start
    x = np.zeros(num, dtype=complex)
    inside = (t >= 0) & (t < 10 * N)
    tt = t[inside]
    chirp = np.floor(tt / N)
    u = tt - chirp * N
    theta = (u * u - N * u) / (4 * N)
    theta = np.where(chirp >= 8, -theta, theta)
    x[inside] = amp * np.exp(2j * np.pi * (theta + freq_hz / FS * tt) + 1j * phase)
    # BPSK tail after t_sync, 4 samples per symbol
    after = t >= 10 * N
    if after.any():
        rng = np.random.default_rng(int(start * 7) & 0xFFFF)
        nsym = int(after.sum()) // 4 + 2
        sym = rng.choice([-1.0, 1.0], nsym)
        ta = t[after] - 10 * N
        x[after] = amp * sym[(ta // 4).astype(int)] * np.exp(2j * np.pi * freq_hz / FS * t[after] + 1j * phase)
    return x


def quantize(x):
    re = np.clip(np.floor(x.real + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.floor(x.imag + 0.5), -32768, 32767).astype(np.int64)
    return re + 1j * im


def noise(rng, shape, sigma):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * sigma / math.sqrt(2)
