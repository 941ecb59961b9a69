#!/usr/bin/env python3
"""Floating-point model checks of the demodulation chain"""

import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from plk_cmodel import CModel  # noqa: E402
from plk_float import (  # noqa: E402
    BurstFormat,
    Channel,
    FloatChain,
    ber_interval,
    ber_theory,
    ebn0_for_ber,
    implementation_loss,
)

# Acquisition leaves at most a quarter of a 1.25 kHz bin
RESIDUAL_HZ = 312.5
TARGET_BER = 1e-3
TARGET_LOSS_DB = 0.6

# Agreement of the bit-accurate chain with the float chain. The LLR bounds
# allow for rounding and for the quantization noise of 16-bit samples at an
# input amplitude of a few hundred LSB.
PHASE_BOUND_TURN = 2.0**-10
FREQ_BOUND = 2.0**-14
LLR_MEAN_BOUND = 1.0
LLR_P99_BOUND = 2.0
LLR_MAX_BOUND = 4.0


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        if ok:
            self.passed += 1
            print(f"  ok    {text}", flush=True)
        else:
            self.failed += 1
            print(f"  FAIL  {text}", flush=True)


def freq_word(hz):
    return int(round(hz / 640e3 * 2**32))


def random_burst(rng, fmt, snr_db, amplitude, seed):
    """A burst with random timing, carrier, Doppler rate and acquisition residual"""
    offset = rng.uniform(-40e3, 40e3)
    channel = Channel(
        fmt,
        tsync=20000 + rng.uniform(0, 1),
        offset_hz=offset,
        rate_hz_s=rng.uniform(-1000, 1000),
        phase=rng.uniform(0, 2 * math.pi),
        amplitude=amplitude,
        snr_db=snr_db,
        seed=seed,
    )
    channel.generate()
    word = freq_word(offset + rng.uniform(-RESIDUAL_HZ, RESIDUAL_HZ))
    return channel, word


def check_theory(results):
    print("theory: uncoded BPSK in AWGN", flush=True)
    known = [(0.0, 7.865e-2), (6.7895, 1.0e-3), (9.5879, 1.0e-5)]
    for ebn0, ber in known:
        value = float(ber_theory(ebn0))
        results.check(abs(value / ber - 1) < 2e-3, f"BER at {ebn0:.2f} dB is {value:.4e} (expected {ber:.3e})")
    back = float(ebn0_for_ber(ber_theory(7.39)))
    results.check(abs(back - 7.39) < 1e-9, f"Eb/N0 round trip gives {back:.6f} dB")
    loss = implementation_loss(1200, 1_000_000, 6.7895)
    results.check(0.0 < loss < 0.2, f"implementation loss of 1.2e-3 at 6.79 dB is {loss:.3f} dB")


def check_clean(results):
    print("float chain: strong bursts at every symbol rate", flush=True)
    rng = np.random.default_rng(5)
    for rate_code in range(4):
        fmt = BurstFormat(rate_code=rate_code, rolloff=rate_code % 2, pilot_len=8 if rate_code % 2 else 16,
                          spacing=64, payload=200, quadratic=rate_code >= 2)
        channel, word = random_burst(rng, fmt, 25.0, 2000.0, 10 + rate_code)
        _, fraction = channel.tsync_fields()
        result = FloatChain(fmt, word, fraction, channel.first_frame).run(channel.samples)
        llr = np.array(result.llr)
        errors = int(np.sum((llr < 0) != (channel.bits[: len(llr)] == 1)))
        results.check(result.sync_index == 39, f"rate code {rate_code}: sync word ends at strobe {result.sync_index}")
        results.check(result.end_code == "complete" and len(llr) == fmt.payload,
                      f"rate code {rate_code}: {result.end_code}, {len(llr)} LLRs, {errors} bit errors")
        results.check(errors == 0, f"rate code {rate_code}: no bit errors at 25 dB")


def check_agreement(results, cmodel):
    print("bit-accurate chain against the float chain", flush=True)
    rng = np.random.default_rng(17)
    phase_worst = 0.0
    for case in range(8):
        rate_code = case % 4
        fmt = BurstFormat(
            rate_code=rate_code,
            rolloff=int(rng.integers(0, 2)),
            pilot_len=int(rng.choice([8, 16])),
            spacing=int(rng.choice([32, 64, 128, 256])),
            payload=int(rng.integers(100, 600)),
            sync_word=int(rng.integers(0, 2**32)),
            quadratic=bool(case % 3 == 0),
        )
        snr = 6.0 - 10 * math.log10(fmt.sps) + rng.uniform(0, 6)
        channel, word = random_burst(rng, fmt, snr, float(rng.choice([600.0, 2500.0])), 100 + case)
        frame, fraction = channel.tsync_fields()
        floated = FloatChain(fmt, word, fraction, channel.first_frame).run(channel.samples)
        exact = cmodel.chain(fmt, word, frame, fraction, channel.first_frame, channel.samples)
        name = f"case {case} (rate {rate_code}, PL {fmt.pilot_len}, PS {fmt.spacing}, N {fmt.payload})"

        # End, grid and segment count
        codes = {0: "complete", 1: "sync", 2: "lock"}
        end = exact["ends"][0] if exact["ends"] else (None, None)
        results.check(end[0] == floated.end_frame and codes.get(end[1]) == floated.end_code,
                      f"{name}: end {end} against {floated.end_frame} {floated.end_code}")
        results.check(len(exact["llr"]) == len(floated.llr),
                      f"{name}: {len(exact['llr'])} LLRs against {len(floated.llr)}")

        # Pilot block phases and segment frequencies
        worst_phase = 0.0
        worst_freq = 0.0
        for index, block in enumerate(exact["blocks"]):
            if index + 1 >= len(floated.block_phase):
                break
            diff = (block["phs"] / 65536.0 - floated.block_phase[index] + 0.5) % 1.0 - 0.5
            worst_phase = max(worst_phase, abs(diff))
            worst_freq = max(worst_freq, abs(block["nu"] / 2.0**24 - floated.segment_freq[index + 1]))
        phase_worst = max(phase_worst, worst_phase)
        results.check(worst_phase <= PHASE_BOUND_TURN, f"{name}: block phase within {worst_phase:.2e} turn")
        results.check(worst_freq <= FREQ_BOUND, f"{name}: segment frequency within {worst_freq:.2e} turn per symbol")

        # Soft bits where neither saturates
        count = min(len(exact["llr"]), len(floated.llr))
        if count == 0:
            results.check(False, f"{name}: no LLRs to compare")
            continue
        reference = np.clip(np.round(np.array(floated.llr[:count])), -127, 127)
        seen = np.array(exact["llr"][:count])
        inside = np.abs(reference) < 120
        diff = np.abs(seen[inside] - reference[inside])
        mean = float(np.mean(diff)) if diff.size else 0.0
        p99 = float(np.percentile(diff, 99)) if diff.size else 0.0
        worst = float(np.max(diff)) if diff.size else 0.0
        results.check(mean <= LLR_MEAN_BOUND and p99 <= LLR_P99_BOUND and worst <= LLR_MAX_BOUND,
                      f"{name}: LLR error mean {mean:.3f}, 99th percentile {p99:.0f}, worst {worst:.0f} LSB")
    print(f"  worst block phase difference {phase_worst:.2e} turn", flush=True)


def ber_job(args):
    """Demodulate a share of the BER bursts with the bit-accurate chain"""
    out_dir, seeds, ebn0_db, amplitude, float_bursts = args
    cmodel = CModel(out_dir)
    errors = 0
    bits = 0
    lost = 0
    float_errors = 0
    float_bits = 0
    groups = {}
    for number, seed in enumerate(seeds):
        rng = np.random.default_rng(seed)
        fmt = BurstFormat(rate_code=3, rolloff=int(rng.integers(0, 2)), pilot_len=16, spacing=256, payload=2048,
                          sync_word=int(rng.integers(0, 2**32)), quadratic=bool(seed % 2))
        snr = ebn0_db - 10 * math.log10(fmt.sps)
        channel, word = random_burst(rng, fmt, snr, amplitude, seed)
        frame, fraction = channel.tsync_fields()
        exact = cmodel.chain(fmt, word, frame, fraction, channel.first_frame, channel.samples)
        llr = np.array(exact["llr"])
        burst_errors = int(np.sum((llr < 0) != (channel.bits[: len(llr)] == 1)))
        errors += burst_errors
        lost += fmt.payload - len(llr)
        bits += fmt.payload
        key = (fmt.beta, "quadratic" if fmt.quadratic else "linear")
        group = groups.setdefault(key, [0, 0, 0])
        group[0] += burst_errors + fmt.payload - len(llr)
        group[1] += fmt.payload
        group[2] = max(group[2], burst_errors)

        # Run a few bursts through the float chain as a reference
        if number < float_bursts:
            floated = np.array(FloatChain(fmt, word, fraction, channel.first_frame).run(channel.samples).llr)
            float_errors += int(np.sum((floated < 0) != (channel.bits[: len(floated)] == 1)))
            float_errors += fmt.payload - len(floated)
            float_bits += fmt.payload
    return errors, bits, lost, float_errors, float_bits, groups


def check_ber(results, out_dir, symbols, workers):
    ebn0 = float(ebn0_for_ber(TARGET_BER)) + TARGET_LOSS_DB
    bursts = -(-symbols // 2048)
    print(f"BER of the bit-accurate chain at 20 ksym/s, PL 16, PS 256, Eb/N0 {ebn0:.2f} dB, "
          f"{bursts} bursts of 2048 data symbols", flush=True)
    start = time.time()
    shares = [(out_dir, list(range(1000 + w, 1000 + bursts, workers)), ebn0, 1000.0, 4) for w in range(workers)]
    with multiprocessing.Pool(workers) as pool:
        totals = pool.map(ber_job, shares)
    errors = sum(t[0] for t in totals)
    bits = sum(t[1] for t in totals)
    lost = sum(t[2] for t in totals)
    low, high = ber_interval(errors + lost, bits)
    ber = (errors + lost) / bits
    loss = implementation_loss(errors + lost, bits, ebn0)
    print(f"  {errors} bit errors and {lost} symbols lost in {bits} bits, BER {ber:.3e} "
          f"(95% interval {low:.2e} to {high:.2e}), theory {float(ber_theory(ebn0)):.3e}, "
          f"loss {loss:.2f} dB, {time.time() - start:.0f} s", flush=True)
    # Break the result down by roll-off and interpolation mode
    groups = {}
    for total in totals:
        for key, (group_errors, group_bits, group_worst) in total[5].items():
            group = groups.setdefault(key, [0, 0, 0])
            group[0] += group_errors
            group[1] += group_bits
            group[2] = max(group[2], group_worst)
    for (beta, mode), (group_errors, group_bits, group_worst) in sorted(groups.items()):
        print(f"  roll-off {beta}, {mode} interpolation: BER {group_errors / group_bits:.3e} over {group_bits} bits, "
              f"worst burst {group_worst} errors", flush=True)
    float_errors = sum(t[3] for t in totals)
    float_bits = sum(t[4] for t in totals)
    if float_bits:
        print(f"  float chain on {float_bits} of the same bits: {float_errors} errors, "
              f"BER {float_errors / float_bits:.3e}", flush=True)
    results.check(lost == 0, f"every burst complete ({lost} symbols lost)")
    results.check(ber <= TARGET_BER, f"BER {ber:.3e} at {ebn0:.2f} dB is within {TARGET_LOSS_DB} dB of theory")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(os.getcwd(), "build", "pymodel"))
    parser.add_argument("--symbols", type=int, default=300_000)
    parser.add_argument("--workers", type=int, default=4)
    args = parser.parse_args()

    results = Results()
    check_theory(results)
    check_clean(results)
    try:
        cmodel = CModel(args.build)
    except (OSError, RuntimeError) as error:
        results.check(False, f"bit-accurate model loads ({error})")
        cmodel = None
    if cmodel is not None:
        check_agreement(results, cmodel)
        check_ber(results, args.build, args.symbols, args.workers)
    print(f"{results.passed} passed, {results.failed} failed")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
