Burst waveform
==============

Polokwane-RX receives short BPSK bursts, each announced by a chirp preamble. This chapter defines the waveform that the block expects and that the reference model's generator produces. Every burst parameter listed here is a per-channel committed setting (see the register chapter) except the carrier offset, Doppler rate, timing and amplitude, which the block estimates.

Time reference
--------------

Times are given in seconds or in channel samples. The channel sample rate is 640 ksps, so one channel sample lasts 1.5625 us. The input sample rate is NUM_CH x 320 ksps (10.24 Msps at 32 channels).

The end of the last down-chirp is called t_sync. It is the first instant of the sync word and the burst's time reference. Every other instant of the burst is given relative to it.

Preamble
--------

The preamble is eight up-chirps followed by two down-chirps, with no gap between them. Each chirp lasts T_c = CHIRP_N / 640 kHz = 0.8 ms (CHIRP_N = 512 in every build) and sweeps 320 kHz.

Within one up-chirp, with t measured from the chirp's start (0 <= t < T_c), the instantaneous frequency is

.. math::

   f_{up}(t) = -160\,\mathrm{kHz} + \frac{320\,\mathrm{kHz}}{T_c}\, t

and the complex envelope is

.. math::

   c_{up}(t) = \exp\left(j 2\pi \left(-160\,\mathrm{kHz}\cdot t + \frac{160\,\mathrm{kHz}}{T_c}\, t^2\right)\right).

A down-chirp is the complex conjugate, c_down(t) = conj(c_up(t)). Every chirp starts with phase zero. The preamble occupies t_sync - 10 T_c <= t < t_sync, so its first channel sample is t_sync minus 10 x CHIRP_N channel samples.

Symbols
-------

After the preamble come the symbols, at the symbol rate R_s of 160, 80, 40 or 20 ksym/s (4, 8, 16 or 32 channel samples per symbol, rate codes 0 to 3). The symbol stream is:

1. The sync word: 32 symbols from the channel's 32-bit sync pattern, bit 31 first.
2. Pilot block 0: PL pilot symbols (PL = 8 or 16).
3. Segments: PS data symbols followed by a pilot block of PL symbols, repeated. PS is 32 to MAX_PILOT_SPACING. The last segment holds the remaining data symbols, may be shorter than PS and is always followed by a pilot block.

The payload holds 1 to MAX_PAYLOAD data symbols. The number of segments is ceil(payload / PS), and the burst carries 32 + PL x (1 + segments) + payload symbols in all.

Every bit maps to a symbol as bit 0 to +1 and bit 1 to -1. Pilot symbols are +1. A positive LLR in a record means that bit 0 is the more likely value.

Symbol k of the stream (k = 0 for the first sync-word symbol) is centred at

.. math::

   t_k = t_{sync} + \left(k + \tfrac{1}{2}\right) T_s, \qquad T_s = 1/R_s .

Pulse shape
-----------

Each symbol is a root-raised-cosine pulse p(t) of roll-off 0.25 or 0.35, truncated to |t| <= 8 T_s and scaled so that the integral of p(t) squared over all t equals T_s. The symbol part of the envelope is

.. math::

   d(t) = \sum_k a_k\, p(t - t_k)

with a_k = +1 or -1. Pulse tails before t_sync overlap the end of the last down-chirp and are added to it.

Carrier, amplitude and noise
----------------------------

The complex envelope of the whole burst, e(t) = c(t) + d(t), where c(t) is the preamble, has a mean power of about one. The received signal is

.. math::

   x(t) = A\, e(t)\, \exp\left(j\left(\theta_0 + 2\pi f_b (t - t_{sync}) + \pi \nu (t - t_{sync})^2\right)\right)

where A is the amplitude in input LSBs, f_b the carrier frequency relative to the centre of the input band at t_sync, nu the Doppler rate in Hz/s (up to 1 kHz/s in magnitude) and theta_0 the carrier phase at t_sync. The carrier offset of a burst is f_b minus the centre frequency of the channel that owns it. Channel c is centred at c x 320 kHz for c < NUM_CH / 2 and at (c - NUM_CH) x 320 kHz otherwise.

Noise is complex, white and Gaussian over the whole input band. The SNR per channel sample is the ratio of the burst power A^2 to the noise power in a 640 kHz band, so the noise variance per input sample (I and Q together) is A^2 / SNR x (NUM_CH x 320 kHz) / 640 kHz.

Input samples
-------------

Input sample n is x(n / f_in) plus noise, with f_in = NUM_CH x 320 ksps, rounded to the nearest integer in I and Q separately and saturated to the signed 16-bit range. Sample n = 0 is the first sample that the block accepts after reset. The filter bank delays the burst by its group delay, so t_sync as reported by the acquisition is measured at the channel output. The delay in channel samples is given in the filter-bank chapter.
