#!/usr/bin/env python3
"""Preamble acquisition reference, written from the acquisition chapter."""

import math

import numpy as np

N = 512
MASK32 = 0xFFFFFFFF
STRONG_METRIC = 1024


def rnd(x):
    return math.floor(x + 0.5)


def chirp_table():
    table = []
    for v in range(N):
        turns = ((v * v - N * v) % (4 * N)) / (4 * N)
        table.append((rnd(32767 * math.cos(2 * math.pi * turns)),
                      rnd(32767 * math.sin(2 * math.pi * turns))))
    return np.array(table, dtype=np.int64)


def twiddle_table():
    return np.array([(rnd(32767 * math.cos(2 * math.pi * i / 1024)),
                      -rnd(32767 * math.sin(2 * math.pi * i / 1024)))
                     for i in range(1024)], dtype=np.int64)


REF = chirp_table()
TW = twiddle_table()
ATAN = [rnd(65536 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(16)]


def bitrev(n, bits):
    return int(format(n, "0%db" % bits)[::-1], 2)


def fft(re, im):
    """Radix-2^2 DIF in array form, output in natural bin order."""
    m = len(re)
    re = re.copy()
    im = im.copy()
    bits = m.bit_length() - 1
    p = 0
    while 4 ** (p + 1) <= m:
        b = m // 4 ** p
        q = b // 4
        r = re.reshape(-1, 2, 2, q)
        i = im.reshape(-1, 2, 2, q)
        # first butterfly over n1
        ar, ai, br, bi = r[:, 0].copy(), i[:, 0].copy(), r[:, 1].copy(), i[:, 1].copy()
        r[:, 0], i[:, 0] = (ar + br + 1) >> 1, (ai + bi + 1) >> 1
        r[:, 1], i[:, 1] = (ar - br + 1) >> 1, (ai - bi + 1) >> 1
        # -j on the odd half, then second butterfly over n2
        br, bi = r[:, :, 1].copy(), i[:, :, 1].copy()
        br[:, 1], bi[:, 1] = bi[:, 1].copy(), -br[:, 1]
        ar, ai = r[:, :, 0].copy(), i[:, :, 0].copy()
        r[:, :, 0], i[:, :, 0] = (ar + br + 1) >> 1, (ai + bi + 1) >> 1
        r[:, :, 1], i[:, :, 1] = (ar - br + 1) >> 1, (ai - bi + 1) >> 1
        # twiddles
        n3 = np.arange(q)
        for n1 in (0, 1):
            for n2 in (0, 1):
                e = n3 * (n1 + 2 * n2)
                w = TW[(e * 1024 // b)]
                xr, xi = r[:, n1, n2].copy(), i[:, n1, n2].copy()
                yr = (xr * w[:, 0] - xi * w[:, 1] + (1 << 14)) >> 15
                yi = (xr * w[:, 1] + xi * w[:, 0] + (1 << 14)) >> 15
                keep = e == 0
                r[:, n1, n2] = np.where(keep, xr, yr)
                i[:, n1, n2] = np.where(keep, xi, yi)
        re = r.reshape(-1)
        im = i.reshape(-1)
        p += 1
    if bits % 2:
        ar, ai, br, bi = re[0::2].copy(), im[0::2].copy(), re[1::2].copy(), im[1::2].copy()
        re[0::2], im[0::2] = (ar + br + 1) >> 1, (ai + bi + 1) >> 1
        re[1::2], im[1::2] = (ar - br + 1) >> 1, (ai - bi + 1) >> 1
    order = np.array([bitrev(n, bits) for n in range(m)])
    out_re = np.zeros(m, dtype=np.int64)
    out_im = np.zeros(m, dtype=np.int64)
    out_re[order] = re
    out_im[order] = im
    return out_re, out_im


def s32(x):
    x &= MASK32
    return x - (1 << 32) if x & (1 << 31) else x


def msb(x):
    return x.bit_length() - 1


def cordic_angle(sr, si):
    mx = max(abs(sr), abs(si))
    k = max(0, msb(mx) - 21) if mx else 0
    x, y, z = sr >> k, si >> k, 0
    if x < 0:
        x, y, z = -x, -y, 1 << 15
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return z & 0xFFFF


def subbin(a0, a1):
    return sum(1 for i in range(1, 9) if (17 - 2 * i) ** 2 * a1 >= (2 * i - 1) ** 2 * a0)


class Entry:
    def __init__(self, ku):
        self.state = "OPEN"
        self.ku = ku
        self.age = 0
        self.n = 0
        self.q = [0, 0, 0, 0]
        self.zu = 0
        self.hist = []
        self.s = [0, 0]
        self.rc = 0
        self.kd = 0
        self.kc = 0
        self.r = [0, 0, 0, 0]
        self.zd = 0
        self.ue = [0, 0]
        self.de = [0, 0]
        self.result = None
        self.pu_prev = 0
        self.mu_prev = 0
        self.pu_old = 0
        self.mu_old = 0


class Acq:
    def __init__(self, num_ch, m, pre=0x100, det=0xC0, conf=0xC0):
        self.num_ch = num_ch
        self.m = m
        self.h = m // 2
        self.l = 2 * N // m
        self.bits = m.bit_length() - 1
        self.pre, self.det, self.conf = pre, det, conf
        self.enable = (1 << num_ch) - 1
        self.dropped = 0
        self.entries = [[None, None] for _ in range(num_ch)]
        self.released = [None] * num_ch
        self.next_grid = m - 1
        self.confs = []
        self.dups = 0

    def window(self, ring, ch, g):
        m = self.m
        frames = np.arange(g - m + 1, g + 1)
        x = ring[ch, frames]
        xi, xq = x.real.astype(np.int64), x.imag.astype(np.int64)
        ref = REF[frames % N]
        rr, ri = ref[:, 0], ref[:, 1]
        ur = (xi * rr + xq * ri + (1 << 14)) >> 15
        ui = (xq * rr - xi * ri + (1 << 14)) >> 15
        dr = (xi * rr - xq * ri + (1 << 14)) >> 15
        di = (xq * rr + xi * ri + (1 << 14)) >> 15
        return fft(ur, ui), fft(dr, di)

    def set_enable(self, mask):
        """A channel disabled at any time before a sweep counts as disabled in it."""
        full = (1 << self.num_ch) - 1
        self.enable = mask & full
        self.dropped |= ~mask & full

    def sweep(self, ring, g):
        """Process grid point g; ring[ch, frame] holds complex int samples."""
        m, h = self.m, self.h
        full = (1 << self.num_ch) - 1
        flush = (~self.enable | self.dropped) & full
        self.dropped = ~self.enable & full
        for ch in range(self.num_ch):
            if (flush >> ch) & 1:
                # a disable frees the unconfirmed entries and keeps the held ones
                self.entries[ch] = [e if e is not None and e.state == "HELD" else None
                                    for e in self.entries[ch]]
            if not (self.enable >> ch) & 1:
                continue
            (ur, ui), (dr, di) = self.window(ring, ch, g)
            pu_array = ur * ur + ui * ui
            pd_array = dr * dr + di * di
            mu = int(pu_array.sum()) >> self.bits
            cu_array = self.cells(pu_array)
            cd_array = self.cells(pd_array)
            # argmax returns the first, so the lower index wins a tie
            kp = int(np.argmax(cu_array))
            kq = int(np.argmax(cd_array))
            pu = [int(v) for v in pu_array]
            pd = [int(v) for v in pd_array]
            cu = [int(v) for v in cu_array]
            pdm = int(cd_array[kq])
            ents = self.entries[ch]
            for j in range(2):
                e = ents[j]
                if e is None or e.state == "HELD":
                    continue
                e.age += 1
                e.pu_old, e.mu_old = e.pu_prev, e.mu_prev
                pu_c = cu[e.ku]
                if e.state == "CROSSED":
                    # take the crossing back if the up cell still beats the down cell at kd
                    if pu_c >= int(cd_array[e.kd]):
                        e.state = "DETECTED"
                        e.hist = []
                    else:
                        e.state = "CONFIRMING"
                elif e.state == "DETECTED" and pdm > pu_c and 16 * pdm >= self.pre * mu:
                    a_prev = self.level(e, e.pu_prev, e.mu_prev)
                    a_cur = self.level(e, pu_c, mu)
                    if self.l == 1:
                        # cap the count of the window with the single up run, which reads high
                        a_cur = min(a_cur, 5)
                        if a_cur == 0:
                            a_prev = min(a_prev, 5)
                    if a_cur <= 5 or self.l == 1:
                        e.state = "CROSSED"
                        e.kd = kq
                        c1 = g - h + 1
                        ests = []
                        for cen, a8 in ((c1 - h, a_prev), (c1, a_cur)):
                            if 3 <= a8 <= 7:
                                ests.append(cen + (a8 - 4) * m // 8 - 3 * m // 16)
                        if len(ests) == 2:
                            e.rc = (ests[0] + ests[1]) >> 1
                        elif ests:
                            e.rc = ests[0]
                        elif a_prev <= 2:
                            e.rc = c1 - 13 * m // 16 - N // 4
                        else:
                            e.rc = c1 - h // 2
                        if self.l > 1:
                            e.kd = self.down_bin(e, cd_array, kq, mu)
                        continue
                if e.state in ("OPEN", "DETECTED"):
                    bins = self.bins(e.ku)
                    add = [pu[b] for b in bins]
                    e.q = [a + b for a, b in zip(e.q, add)]
                    e.ue = [a + b for a, b in zip(e.ue, self.outer(pu, e.ku))]
                    e.zu += mu
                    e.n += 1
                    e.pu_prev = cu[e.ku]
                    e.mu_prev = mu
                    cur = ((int(ur[bins[0]] - ur[bins[1]]), int(ui[bins[0]] - ui[bins[1]])),
                           (int(ur[bins[2]] - ur[bins[3]]), int(ui[bins[2]] - ui[bins[3]])))
                    if self.l == 1:
                        # the pair sums as well, because at L = 1 the two bins of a pair can be in phase
                        cur += ((int(ur[bins[0]] + ur[bins[1]]), int(ui[bins[0]] + ui[bins[1]])),
                                (int(ur[bins[2]] + ur[bins[3]]), int(ui[bins[2]] + ui[bins[3]])))
                    if len(e.hist) >= self.l:
                        old = e.hist[-self.l]
                        for (ar, ai), (br, bi) in zip(cur, old):
                            e.s[0] += ar * br + ai * bi
                            e.s[1] += ai * br - ar * bi
                    e.hist.append(cur)
                    e.hist = e.hist[-self.l:]
                    if e.state == "OPEN" and e.n >= self.l + 2 and 16 * sum(e.q) >= self.det * e.zu:
                        e.state = "DETECTED"
                    if e.age >= 20 * N // m + 2 or e.n >= 63:
                        ents[j] = None
                        continue
                if e.state == "CONFIRMING":
                    add = [pd[b] for b in self.bins(e.kd)]
                    e.r = [a + b for a, b in zip(e.r, add)]
                    e.de = [a + b for a, b in zip(e.de, self.outer(pd, e.kd))]
                    e.zd += mu
                    e.kc = min(e.kc + 1, 7)
                    if s32(g + h - (e.rc + 2 * N - 1)) > 0 and e.kc >= self.l:
                        if 16 * sum(e.r) >= self.conf * e.zd:
                            res = self.resolve(ch, e)
                            if res is None:
                                ents[j] = None
                            else:
                                e.state = "HELD"
                                e.result = res
                        else:
                            ents[j] = None
            # renew, restart or open on the up peak
            if 16 * cu[kp] >= self.pre * mu:
                near = False
                loud = 16 * cu[kp] >= 4 * self.pre * mu
                excess = cu[kp] - 4 * mu
                for j in range(2):
                    e = ents[j]
                    if e is None:
                        continue
                    distance = min((e.ku - kp) % h, (kp - e.ku) % h)
                    if distance > 8:
                        continue
                    near = True
                    if e.state not in ("OPEN", "DETECTED"):
                        continue
                    if ((e.state == "OPEN" and distance >= 2) or
                            e.n * excess >= 4 * (sum(e.q) - 4 * e.zu) or
                            (loud and e.n >= 2 and excess >= 4 * (e.pu_old - 4 * e.mu_old))):
                        fresh = Entry(kp)
                        fresh.age = 0 if loud else e.age
                        ents[j] = fresh
                    elif loud:
                        e.age = 0
                if not near:
                    slot = None
                    for j in range(2):
                        if ents[j] is None:
                            slot = j
                            break
                    if slot is None:
                        opens = [j for j in range(2) if ents[j].state == "OPEN"]
                        if opens:
                            slot = max(opens, key=lambda j: (ents[j].age, -j))
                    if slot is not None:
                        ents[slot] = Entry(kp)
        self.release(g, flush)

    @staticmethod
    def level(e, pw, mw):
        """Eighths of the full up level seen in a window, 0 to 8."""
        full = sum(e.q) - 4 * e.zu
        return sum(1 for k in range(1, 9) if 256 * e.n * (pw - 4 * mw) >= (2 * k - 1) ** 2 * full)

    def down_bin(self, e, cd, kq, mu):
        """Among the strong down peaks, the one nearest to where the start estimate puts the down tone."""
        h = self.h
        size = h // 16
        guess = (e.ku + (e.rc % N) * self.m // N) % h

        def distance(a, b):
            return min((a - b) % h, (b - a) % h)

        kd = kq
        for j in range(16):
            k = j * size + int(np.argmax(cd[j * size:(j + 1) * size]))
            if (2 * int(cd[k]) >= int(cd[kq]) and 16 * int(cd[k]) >= self.pre * mu and distance(k, kq) > 8
                    and distance(k, guess) < distance(kd, guess)):
                kd = k
        return kd

    def cells(self, power):
        h = self.h
        k = np.arange(h)
        return power[k] + power[k + 1] + power[k + h] + power[(k + h + 1) % self.m]

    def outer(self, p, k):
        # Word powers one bin below and two above the pair
        h = self.h
        below, above = (k - 1) % h, (k + 2) % h
        return [p[below] + p[below + h], p[above] + p[above + h]]

    def bins(self, k):
        return (k, k + 1, k + self.h, (k + self.h + 1) % self.m)

    def position(self, k, p, outer, z):
        """Centroid of four neighbouring word powers with the noise removed, in eighths from bin k."""
        h, m = self.h, self.m
        v = [outer[0] - 2 * z, p[0] + p[2] - 2 * z, p[1] + p[3] - 2 * z, outer[1] - 2 * z]
        total = sum(v)
        if total > 0:
            weighted = -15 * v[0] + v[1] + 17 * v[2] + 33 * v[3]
            mm = -8 + sum(1 for t in range(-7, 17) if weighted >= t * 2 * total)
        else:
            mm = 4
        upper = 1 if p[2] + p[3] > p[0] + p[1] else 0
        u8 = (8 * k + mm + 8 * h * upper) % (8 * m)
        return (u8 << (29 - self.bits)) & MASK32

    @staticmethod
    def pair_power(p, outer, z, windows):
        """Signal power per window of the best pair of neighbouring word powers around a peak."""
        w0, w1 = p[0] + p[2], p[1] + p[3]
        best = max(outer[0] + w0, w0 + w1, w1 + outer[1])
        return max(0, best - 4 * z) // windows

    def resolve(self, ch, e):
        u = self.position(e.ku, e.q, e.ue, e.zu)
        d_w = self.position(e.kd, e.r, e.de, e.zd)
        qlo, qhi = e.q[0] + e.q[1], e.q[2] + e.q[3]
        rlo, rhi = e.r[0] + e.r[1], e.r[2] + e.r[3]
        weak = min(qlo, qhi) + min(rlo, rhi)
        strong = max(qlo, qhi) + max(rlo, rhi)
        balanced = 2 * weak >= strong
        # at M = 1024 the noise of both sums, 2 zu + 2 zd each, is taken out of the wider test
        split = balanced or (self.m == 1024 and 4 * weak >= strong + 6 * (e.zu + e.zd))
        d = (d_w - u) & MASK32
        # a shift that the wider test alone asks for must land s0 within 5N/16 to 11N/16
        if split and not balanced and not 5 <= ((d + (1 << 31)) & MASK32) >> 28 <= 10:
            split = False
        if split and ((d >> 31) & 1) == ((d >> 30) & 1):
            d_w = (d_w + (1 << 31)) & MASK32
            d = (d_w - u) & MASK32
        s0 = d >> 15
        fc = (u + (d >> 1) - ((d >> 31) << 31)) & MASK32
        if balanced:
            alt = (fc + (1 << 31)) & MASK32
            if abs(s32(alt)) < abs(s32(fc)):
                fc = alt
        # t_sync
        rc = e.rc & MASK32
        diff = (s0 - 256 * rc) % (256 * N)
        if diff >= 128 * N:
            diff -= 256 * N
        r = 256 * rc + diff
        t = (r + 256 * 2 * N) & ((1 << 40) - 1)
        # fine offset
        if e.s[0] == 0 and e.s[1] == 0:
            fo = fc
        else:
            phi = cordic_angle(e.s[0], e.s[1])
            fp = (phi << 7) & MASK32
            delta = (fp - fc) & ((1 << 23) - 1)
            if delta >= 1 << 22:
                delta -= 1 << 23
            fo = (fc + delta) & MASK32
        if abs(s32(fo)) > 0x48000000:
            return None
        rs = sum(e.r)
        metric = min(65535, (16 * rs) // e.zd) if e.zd else 65535
        power = min(self.pair_power(e.q, e.ue, e.zu, e.n), self.pair_power(e.r, e.de, e.zd, e.kc))
        return {"ch": ch, "frame": (t >> 8) & MASK32, "frac": t & 255, "freq": fo,
                "metric": metric, "power": power, "balanced": balanced}

    def absfreq(self, ch, fo):
        w = 31 + (self.num_ch.bit_length() - 1)
        return ((ch << 31) + s32(fo)) % (1 << w), w

    def relation(self, a, b):
        """0 unrelated, 1 same burst, 2 image half a chirp and 160 kHz apart, 3 image 320 kHz apart."""
        dt = s32(a["frame"] - b["frame"])
        fa, w = self.absfreq(a["ch"], a["freq"])
        fb, _ = self.absfreq(b["ch"], b["freq"])
        df = (fa - fb) % (1 << w)
        if df >= 1 << (w - 1):
            df -= 1 << w
        tol_f = 1 << 24
        if (abs(dt) <= 64 or abs(abs(dt) - N) <= 64) and abs(df) <= tol_f:
            return 1
        if abs(abs(dt) - N // 2) <= 64 and abs(abs(df) - (1 << 30)) <= tol_f:
            return 2
        if abs(dt) <= 64 and abs(abs(df) - (1 << 31)) <= tol_f:
            return 3
        return 0

    @staticmethod
    def hypotheses(res):
        """The confirmation's offset, and the other one of a balanced peak if the channel owns it."""
        other = dict(res, freq=res["freq"] ^ (1 << 31))
        return [res, other] if res["balanced"] and abs(s32(other["freq"])) <= 0x48000000 else [res]

    @staticmethod
    def image_pair(r, other):
        # a pair that takes an other offset counts only half a chirp apart, 320 kHz would join 640 kHz
        return r == 2 or (r == 3 and not other)

    @staticmethod
    def stronger_image(p_other, p_own):
        return 2 * p_other >= 3 * p_own and p_other > p_own

    def wins(self, a, ka, b, kb, shadowed=False):
        """Does b win against a; also the index of a's hypothesis in a same-burst match, or None."""
        for x, ha in enumerate(self.hypotheses(a)):
            for hb in self.hypotheses(b):
                if self.relation(ha, hb) == 1:
                    return (abs(s32(hb["freq"])), kb) < (abs(s32(ha["freq"])), ka), x
        # a shadowed entry never wins as an image
        if not shadowed and any(self.image_pair(self.relation(ha, hb), x or y)
                                for x, ha in enumerate(self.hypotheses(a))
                                for y, hb in enumerate(self.hypotheses(b))):
            if a["metric"] >= STRONG_METRIC:
                return self.stronger_image(b["power"], a["power"]), None
            return (-b["power"], kb) < (-a["power"], ka), None
        return False, None

    def earlier(self, res, last):
        """1 if an earlier release is the same burst as res, 2 if it suppresses res as an image, else 0."""
        found = [self.relation(h, last) for h in self.hypotheses(res)]
        if 1 in found:
            return 1
        image = any(self.image_pair(r, x) for x, r in enumerate(found))
        if image and (res["metric"] < STRONG_METRIC or self.stronger_image(last["power"], res["power"])):
            return 2
        return 0

    def release(self, g, flush=0):
        # judge the held entries of disabled channels first, due or not, then the due ones
        due_after = N // 2 + 3 * self.h // 2 + 64
        self.release_pass(lambda ch, res: (flush >> ch) & 1, 1)
        self.release_pass(lambda ch, res: s32(g - res["frame"]) >= due_after, 0)

    def neighbours(self, ch):
        return {(ch - 1) % self.num_ch, ch, (ch + 1) % self.num_ch}

    def release_pass(self, chosen, disabled):
        held = []
        for ch in range(self.num_ch):
            for j in range(2):
                e = self.entries[ch][j]
                if e is not None and e.state == "HELD":
                    held.append((ch, j, e.result))
        prev = list(self.released)

        # mark in two rounds for the whole pass, the second against the entries the first left unmarked
        def beaten(ch, j, res, skip):
            nbrs = self.neighbours(ch)
            for ch2, j2, res2 in held:
                if (ch2, j2) == (ch, j) or ch2 not in nbrs or (ch2, j2) in skip:
                    continue
                won, x = self.wins(res, (ch, j), res2, (ch2, j2))
                if won and x is None:
                    return True
            return any(prev[c] is not None and self.earlier(res, prev[c]) == 2 for c in nbrs)

        first = {(ch, j) for ch, j, res in held if beaten(ch, j, res, set())}
        shadowed = {(ch, j) for ch, j, res in held if beaten(ch, j, res, first)}

        for ch, j, res in held:
            if not chosen(ch, res):
                continue
            nbrs = self.neighbours(ch)
            lose = False
            used = []
            for ch2, j2, res2 in held:
                if (ch2, j2) == (ch, j) or ch2 not in nbrs:
                    continue
                won, x = self.wins(res, (ch, j), res2, (ch2, j2), (ch2, j2) in shadowed)
                lose = lose or won
                if x is not None:
                    used.append(x)
            for c in nbrs:
                if prev[c] is not None and self.earlier(res, prev[c]):
                    lose = True
            # take the other offset when every same-burst match used it
            if used and all(x == 1 for x in used):
                res = self.hypotheses(res)[1]
            if lose:
                self.dups += 1
            else:
                if disabled:
                    res = dict(res, disabled=1)
                self.confs.append(res)
                self.released[ch] = res
            self.entries[ch][j] = None
