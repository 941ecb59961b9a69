"""Floating-point model of the demodulation chain"""

import cmath
import math
from dataclasses import dataclass, field

import numpy as np
from scipy import special

CHANNEL_RATE = 640e3
CHIRP_N = 512
LAMBDA = 16
RATE_MAX = 1000.0 / CHANNEL_RATE**2
ENERGY_SHARE = 320.0 / (256.0 * 1.646760**2)
SYNC_FIRST = 31
SYNC_LAST = 63
SYNC_THRESH = 28
HALFBAND = (-1.0 / 32, 9.0 / 32, 16.0 / 32, 9.0 / 32, -1.0 / 32)


def ber_theory(ebn0_db):
    """Uncoded BPSK bit error rate in AWGN"""
    ebn0 = 10.0 ** (np.asarray(ebn0_db, dtype=float) / 10.0)
    return 0.5 * special.erfc(np.sqrt(ebn0))


def ebn0_for_ber(ber):
    """Eb/N0 in dB at which uncoded BPSK reaches a bit error rate"""
    return 20.0 * np.log10(special.erfcinv(2.0 * np.asarray(ber, dtype=float)))


def implementation_loss(errors, bits, ebn0_db):
    """Loss in dB of a measured BER against theory at the same Eb/N0"""
    if errors == 0:
        return float("-inf")
    return float(ebn0_db - ebn0_for_ber(errors / bits))


def ber_interval(errors, bits, confidence=0.95):
    """Clopper-Pearson interval of a measured BER"""
    from scipy import stats

    alpha = 1.0 - confidence
    low = stats.beta.ppf(alpha / 2, errors, bits - errors + 1) if errors > 0 else 0.0
    high = stats.beta.ppf(1 - alpha / 2, errors + 1, bits - errors)
    return float(low), float(high)


def rrc(t, beta):
    """Root-raised-cosine pulse with unit energy, t in symbols, cut at 8 symbols"""
    t = np.asarray(t, dtype=float)
    out = np.zeros_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) < 1e-9
    rest = ~(centre | edge)
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / (
        np.pi * tr * (1 - (4 * beta * tr) ** 2)
    )
    out[centre] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * (
        (1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta))
    )
    out[np.abs(t) > 8] = 0.0
    return out


@dataclass
class BurstFormat:
    rate_code: int = 3
    rolloff: int = 1
    pilot_len: int = 16
    spacing: int = 256
    payload: int = 256
    sync_word: int = 0x1ACFFC1D
    quadratic: bool = False

    @property
    def sps(self):
        return 4 << self.rate_code

    @property
    def beta(self):
        return 0.35 if self.rolloff else 0.25

    def segment_lengths(self):
        count = -(-self.payload // self.spacing)
        return [self.spacing] * (count - 1) + [self.payload - (count - 1) * self.spacing]

    def cfg_word(self):
        word = self.rate_code | (self.rolloff << 2) | ((self.pilot_len == 16) << 3)
        word |= int(self.quadratic) << 4
        word |= self.spacing << 8
        word |= self.payload << 20
        return word


def sync_symbols(word):
    # Bit 31 goes first, bit 0 maps to +1
    return np.array([1.0 if ((word >> (31 - i)) & 1) == 0 else -1.0 for i in range(32)])


def burst_symbols(fmt, bits):
    """Symbol stream after the preamble and the index of every data symbol"""
    symbols = list(sync_symbols(fmt.sync_word)) + [1.0] * fmt.pilot_len
    data_index = []
    used = 0
    for length in fmt.segment_lengths():
        for j in range(length):
            data_index.append(len(symbols))
            symbols.append(1.0 - 2.0 * bits[used + j])
        used += length
        symbols.extend([1.0] * fmt.pilot_len)
    return np.array(symbols), np.array(data_index)


@dataclass
class Channel:
    """A burst as seen at the channel output, in channel samples"""

    fmt: BurstFormat
    tsync: float
    offset_hz: float
    rate_hz_s: float = 0.0
    phase: float = 0.0
    amplitude: float = 2000.0
    snr_db: float = 30.0
    seed: int = 1
    bits: np.ndarray = None
    first_frame: int = 0
    samples: np.ndarray = None
    clean: np.ndarray = None

    def generate(self, tail_symbols=24):
        rng = np.random.default_rng(self.seed)
        fmt = self.fmt
        if self.bits is None:
            self.bits = rng.integers(0, 2, fmt.payload)
        symbols, _ = burst_symbols(fmt, self.bits)
        sps = fmt.sps
        tsync_frame = int(math.floor(self.tsync))
        self.first_frame = tsync_frame - 8 * sps
        last = int(math.ceil(self.tsync + (len(symbols) + tail_symbols) * sps))
        n = np.arange(self.first_frame, last, dtype=float)
        t = n - self.tsync

        # Down-chirp before t_sync, pulses after it
        envelope = np.zeros(len(n), dtype=complex)
        chirp = (t < 0) & (t >= -CHIRP_N)
        tc = (t[chirp] + CHIRP_N) / CHANNEL_RATE
        span = CHIRP_N / CHANNEL_RATE
        envelope[chirp] = np.exp(-2j * np.pi * (-160e3 * tc + 160e3 / span * tc * tc))

        # Every symbol centre has the same fraction, so one kernel serves all
        start = self.tsync + 0.5 * sps - self.first_frame
        base = int(math.floor(start))
        fraction = start - base
        offsets = np.arange(-8 * sps - 1, 8 * sps + 2)
        kernel = rrc((offsets - fraction) / sps, fmt.beta)
        train = np.zeros(len(n) + len(kernel), dtype=float)
        train[base + sps * np.arange(len(symbols))] = symbols
        shaped = np.convolve(train, kernel)
        first = -offsets[0]
        envelope += shaped[first : first + len(n)]

        # Carrier with Doppler rate, then noise per channel sample
        seconds = t / CHANNEL_RATE
        carrier = np.exp(
            1j * (self.phase + 2 * np.pi * self.offset_hz * seconds + np.pi * self.rate_hz_s * seconds**2)
        )
        self.clean = self.amplitude * envelope * carrier
        sigma = self.amplitude / math.sqrt(10.0 ** (self.snr_db / 10.0))
        noise = sigma / math.sqrt(2) * (rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n)))
        noisy = self.clean + noise
        self.samples = np.clip(np.round(noisy.real), -32768, 32767) + 1j * np.clip(
            np.round(noisy.imag), -32768, 32767
        )
        return self.samples

    def tsync_fields(self):
        frame = int(math.floor(self.tsync))
        fraction = int(round((self.tsync - frame) * 256))
        if fraction == 256:
            frame, fraction = frame + 1, 0
        return frame, fraction

    @property
    def ebn0_db(self):
        return self.snr_db + 10 * math.log10(self.fmt.sps)


def wrap_turn(value):
    return value - math.floor(value + 0.5)


@dataclass
class ChainResult:
    strobes: list = field(default_factory=list)
    sync_index: int = -1
    block_phase: list = field(default_factory=list)
    block_error: list = field(default_factory=list)
    segment_freq: list = field(default_factory=list)
    segment_curv: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    llr: list = field(default_factory=list)
    rc: list = field(default_factory=list)
    gamma: list = field(default_factory=list)
    snr_db: float = float("nan")
    end_frame: int = None
    end_code: str = None


class FloatChain:
    """The rot-to-llr chain of one context in floating point"""

    def __init__(self, fmt, freq_word, tsync_fraction, first_frame):
        self.fmt = fmt
        self.sps = fmt.sps
        self.freq0 = freq_word / 2.0**32
        self.phi_fraction = tsync_fraction
        self.first_frame = first_frame
        self.result = ChainResult()

        # Rotator
        self.phase = 0.0
        self.freq = self.freq0
        self.rate = 0.0
        self.pending = None
        self.count = 0
        self.stages = [[] for _ in range(fmt.rate_code)]

        # Matched filter
        taps = rrc((np.arange(33) - 16) / 4.0, fmt.beta) / 4.0
        self.taps = [float(v) for v in taps]
        self.line = [0j] * 33

        # Timing
        r = fmt.rate_code
        self.t_pos = 20.0 + ((16.0 * tsync_fraction - 8192.0) / (1 << r)) / 4096.0
        self.present = 0
        self.history = [0j, 0j, 0j]
        self.k = 0
        self.line_re = 0.0
        self.line_im = 0.0
        self.on = False

        # Pilot stage
        self.searching = True
        self.reg = 0
        self.prev_symbol = 0j
        self.pattern = (fmt.sync_word ^ (fmt.sync_word >> 1)) & 0x7FFFFFFF
        self.sync_buffer = []
        self.shadow_phase = 0.0
        self.shadow_freq = 0.0
        self.shadow_rate = 0.0
        self.shadow_pending = None
        self.position = -1
        self.lengths = fmt.segment_lengths()
        self.block = 0
        self.block_sum = 0j
        self.block_energy = 0.0
        self.block_centre_phase = 0.0
        self.segment = []
        self.sub_sum = 0j
        self.sub_count = 0
        self.sub_prev = None
        self.square_line = 0j
        self.psi = []
        self.magnitude = []
        self.energy = []
        self.nu = []
        self.rate_word = 0.0
        self.large_error = False
        self.ended = False

    # Rotator and decimators
    def rotate(self, frame, sample):
        if self.pending is not None and self.pending[0] == frame:
            _, self.freq, self.rate = self.pending
            self.pending = None
        theta = self.phase
        self.phase = (self.phase + self.freq) % 1.0
        self.freq += self.rate
        value = sample * cmath.exp(-2j * math.pi * theta)
        for stage in self.stages:
            stage.append(value)
            if len(stage) % 2 == 1:
                return None
            a = stage
            i = len(a) - 1
            get = lambda j: a[j] if j >= 0 else 0j  # noqa: E731
            value = (
                HALFBAND[0] * get(i) + HALFBAND[1] * get(i - 2) + HALFBAND[2] * get(i - 3)
                + HALFBAND[3] * get(i - 4) + HALFBAND[4] * get(i - 6)
            )
            del a[: max(0, len(a) - 8) // 2 * 2]
        return value

    def matched(self, sample):
        self.line = [sample] + self.line[:-1]
        return sum(t * s for t, s in zip(self.taps, self.line))

    # Timing recovery with the cubic interpolator
    def timing(self, sample):
        n = self.present
        a, b, c = self.history
        d = sample
        strobe = None
        if n - 2 <= self.t_pos < n - 1:
            mu = self.t_pos - (n - 2)
            w3 = -a + 3 * b - 3 * c + d
            w2 = 2 * a - 5 * b + 4 * c - d
            w1 = c - a
            w0 = 2 * b
            strobe = (((w3 * mu + w2) * mu + w1) * mu + w0) / 2
        if self.on:
            power = abs(sample) ** 2
            phase = n % 4
            if phase == 0:
                self.line_re += power
            elif phase == 1:
                self.line_im -= power
            elif phase == 2:
                self.line_re -= power
            else:
                self.line_im += power
        if strobe is not None:
            self.t_pos += 4.0
            if self.on and self.k % 64 == 7:
                angle = math.atan2(self.line_im, self.line_re) / (2 * math.pi)
                estimate = ((-angle) % 1.0) * 4.0
                correction = ((estimate - self.t_pos % 4.0 + 2.0) % 4.0) - 2.0
                self.t_pos += correction
                self.line_re *= 0.5
                self.line_im *= 0.5
            if self.k == 7:
                self.on = True
            self.result.strobes.append((self.k, strobe))
            index = self.k
            self.k = (self.k + 1) % 65536
            strobe = (index, strobe)
        self.history = [b, c, d]
        self.present += 1
        return strobe

    # Shadow of the rotator terms set by the pilot stage
    def shadow_step(self, frame):
        if self.shadow_pending is not None and self.shadow_pending[0] == frame:
            _, self.shadow_freq, self.shadow_rate = self.shadow_pending
            self.shadow_pending = None
        phase = self.shadow_phase
        freq = self.shadow_freq
        self.shadow_phase = (self.shadow_phase + self.shadow_freq) % 1.0
        self.shadow_freq += self.shadow_rate
        return phase, freq

    def send_update(self, frame, nu, rate):
        freq = nu / self.sps
        self.pending = (frame + LAMBDA, self.freq0 + freq, rate)
        self.shadow_pending = (frame + LAMBDA + 20 * (1 << self.fmt.rate_code), freq, rate)
        self.result.updates.append((frame + LAMBDA, freq, rate))

    def end(self, frame, code):
        self.ended = True
        self.result.end_frame = frame
        self.result.end_code = code

    def pilot(self, frame, strobe, shadow_phase, shadow_freq):
        index, y = strobe
        fmt = self.fmt
        if self.searching:
            product = y.real * self.prev_symbol.real + y.imag * self.prev_symbol.imag
            self.prev_symbol = y
            self.reg = ((self.reg << 1) | (1 if product < 0 else 0)) & 0x7FFFFFFF
            self.sync_buffer = (self.sync_buffer + [y])[-32:]
            metric = 31 - bin(self.reg ^ self.pattern).count("1")
            if SYNC_FIRST <= index <= SYNC_LAST and metric >= SYNC_THRESH:
                self.searching = False
                self.result.sync_index = index
                self.position = 0
            elif index == SYNC_LAST:
                self.end(frame, "sync")
            return

        q = self.position
        self.position += 1
        pl = fmt.pilot_len
        block_start = sum(self.lengths[: self.block]) + self.block * pl
        if q < block_start:
            # Data symbol of segment self.block + 1
            self.segment.append((y, shadow_phase))
            z = complex(y.real**2 - y.imag**2, 2 * y.real * y.imag)
            self.sub_sum += z
            self.sub_count += 1
            if self.sub_count == 8:
                if self.sub_prev is not None:
                    self.square_line += self.sub_sum * self.sub_prev.conjugate()
                self.sub_prev = self.sub_sum
                self.sub_sum = 0j
                self.sub_count = 0
            return

        # Pilot symbol of block self.block
        offset = q - block_start
        self.block_sum += y
        self.block_energy += abs(y) ** 2
        if offset == pl // 2:
            self.block_centre_phase = shadow_phase - shadow_freq * (1 << (fmt.rate_code + 1))
        if offset == pl - 1:
            self.complete_block(frame, shadow_freq)

    def complete_block(self, frame, shadow_freq):
        fmt = self.fmt
        pl = fmt.pilot_len
        k = self.block
        theta = cmath.phase(self.block_sum) / (2 * math.pi)
        measured = theta + self.block_centre_phase
        self.magnitude.append(abs(self.block_sum))
        self.energy.append(self.block_energy)

        if k == 0:
            psi = wrap_turn(measured)
            signs = sync_symbols(fmt.sync_word)
            first = sum(s * v for s, v in zip(signs[:16], self.sync_buffer[:16]))
            second = sum(s * v for s, v in zip(signs[16:], self.sync_buffer[16:])) + self.block_sum
            alpha = cmath.phase(second * first.conjugate()) / (2 * math.pi)
            nu = alpha / (16 + pl // 2)
            curv = 0.0
            rate = 0.0
            self.result.block_error.append(0.0)
        else:
            spacing = self.lengths[k - 1] + pl
            square = cmath.phase(self.square_line) / (2 * math.pi) / 16 if self.square_line != 0 else 0.0
            predict = shadow_freq * self.sps + square
            expected = self.psi[-1] + predict * spacing
            error = wrap_turn(measured - expected)
            psi = expected + error
            nu = (psi - self.psi[-1]) / spacing
            self.result.block_error.append(error)
            curv = 0.0
            rate = self.rate_word
            if k >= 2:
                prior = self.lengths[k - 2] + pl
                slope = (nu - self.nu[-1]) / (prior + spacing)
                curv = slope if fmt.quadratic else 0.0
                measured_rate = 2 * slope / self.sps**2
                power = abs(self.block_sum) ** 2
                noise = pl * self.block_energy - power
                if noise <= 0:
                    snr_bits = 31
                elif power == 0:
                    snr_bits = -64
                else:
                    snr_bits = math.floor(math.log2(power)) - math.floor(math.log2(noise))
                steer = (snr_bits + 2 * int(math.log2(pl)) - 11) >> 1
                shift = 2 * (13 - fmt.rate_code - (prior + spacing).bit_length()) - 1 - steer
                shift = min(max(shift, 1), 15)
                rate = self.rate_word + (measured_rate - self.rate_word) / 2**shift
                rate = min(max(rate, -RATE_MAX), RATE_MAX)
            self.release_segment(k, nu, curv, spacing)

            # A block is bad on a large phase error or too little coherent pilot energy
            weak = abs(self.block_sum) ** 2 < ENERGY_SHARE * pl * self.block_energy
            bad = abs(error) > 0.25 or weak
            if bad and self.large_error and k >= 2 and k < len(self.lengths):
                self.end(frame, "lock")
            self.large_error = bad
        self.rate_word = rate
        self.psi.append(psi)
        self.nu.append(nu)
        self.result.block_phase.append(psi)
        self.result.segment_freq.append(nu)
        self.result.segment_curv.append(curv)
        self.send_update(frame, nu, rate)

        # Next block and segment
        self.block += 1
        self.block_sum = 0j
        self.block_energy = 0.0
        self.segment = []
        self.sub_sum = 0j
        self.sub_count = 0
        self.sub_prev = None
        self.square_line = 0j
        if k == len(self.lengths) and not self.ended:
            self.end(frame, "complete")

    # Carrier interpolation and soft bits of one segment
    def release_segment(self, k, nu, curv, spacing):
        pl = self.fmt.pilot_len
        mean = (self.magnitude[-2] + self.magnitude[-1]) / (2 * pl)
        power = (self.energy[-2] + self.energy[-1]) / (2 * pl)
        noise = max(power - mean * mean, 1e-9)
        for j, (y, shadow_phase) in enumerate(self.segment):
            x = (pl + 1 + 2 * j) / 2
            psi = self.psi[-1] + nu * x + curv * x * (x - spacing)
            gamma = psi - shadow_phase
            corrected = y * cmath.exp(-2j * math.pi * gamma)
            self.result.rc.append(corrected.real)
            self.result.gamma.append(gamma)
            self.result.llr.append(8 * mean * corrected.real / noise)
        self.result.snr_db = 10 * math.log10(mean * mean / noise) if mean > 0 else float("nan")

    def push(self, frame, sample):
        """Run one DATA token of the given frame through every stage"""
        if self.ended:
            return
        value = self.rotate(frame, sample)
        strobe = None
        if value is not None:
            strobe = self.timing(self.matched(value))
        shadow_phase, shadow_freq = self.shadow_step(frame)
        if strobe is not None:
            self.pilot(frame, strobe, shadow_phase, shadow_freq)

    def run(self, samples):
        for n, sample in enumerate(samples):
            self.push(self.first_frame + n, complex(sample))
            if self.ended:
                break
        return self.result
