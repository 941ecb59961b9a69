Soft bits
=========

The soft-bit stage (plk_llr) turns every corrected symbol from plk_cpi into an 8-bit log-likelihood ratio. The amplitude and the noise power come from the two pilot blocks around the symbol's segment, so every segment is scaled by its own estimate. The stage has no per-symbol state, accepts one token in every cycle and has a fixed latency. It also reports the burst's SNR estimate in the CLOSE token.

The arithmetic below is exact, in the notation of the pilot chapter. ``bitlen(v)`` is the number of bits of a positive integer v, so that 2^(bitlen(v) - 1) <= v < 2^bitlen(v).

Tokens
------

=======  ============================================================================================
Input    Action
=======  ============================================================================================
START    Clears the context's SNR estimate and is forwarded unchanged.
DATA     Carries one corrected symbol (argument layout in the interpolator chapter). Leaves as an LLR token and updates the context's SNR estimate.
CLOSE    Forwarded with ARG_SNR filled in. Every other field is unchanged.
=======  ============================================================================================

An output DATA token keeps the type, context id, channel and frame of its input token. Its argument holds the LLR in ARG_LLR_LSB (8 bits, signed) and ARG_PRESENT_BIT set, and is zero otherwise.

Amplitude and noise
-------------------

With p = 4 when PL is 8 and p = 5 when PL is 16, so that 2^p = 2 PL is the number of pilots behind msum and esum,

.. math::

   M = msum \gg p, \qquad N_G = \max\left(1,\ ((esum \cdot G2) \gg (p + 4)) - M^2\right), \qquad G2 = 11108.

M is the mean pilot amplitude and N_G the complex noise power per symbol, both scaled by the CORDIC gain G (G2 = floor(4096 G^2 + 1/2)), as is the corrected symbol rc.

LLR
---

For BPSK the log-likelihood ratio of bit 0 is 4 M rc / N_G. The stage outputs it with a scale of 2, so one LSB is half a natural-log unit:

.. math::

   \lambda = \mathrm{sat}_{\pm 127}\left(\frac{8\, M\, rc}{N_G}\right).

The quotient is taken without a divider. With b = bitlen(N_G), the 9-bit mantissa is mant = N_G >> (b - 9) when b >= 9 and N_G << (9 - b) otherwise, so 256 <= mant <= 511. Then

.. math::

   t = M \cdot RECIP[mant - 256], \qquad u = t \cdot rc, \qquad \lambda = \mathrm{sat}_{\pm 127}\left(\mathrm{rnd}(u,\ b + 5)\right),

with RECIP[i] = floor(2^17 / (256 + i) + 1/2) for i = 0 to 255. The LLR is limited to -127 to 127, so it is symmetric about zero. A positive LLR means that bit 0 (symbol +1) is the more likely value.

SNR estimate
------------

Every DATA token sets the context's estimate to

.. math::

   snr = \mathrm{sat16}\left(\mathrm{LOG}(M^2) - \mathrm{LOG}(N_G)\right),

or to -32768 when M is zero. For v >= 1, with b = bitlen(v) and f the six bits below the leading one (f = (v >> (b - 7)) mod 64 when b >= 7 and (v << (7 - b)) mod 64 otherwise),

.. math::

   \mathrm{LOG}(v) = 771\,(b - 1) + LOGT[f], \qquad LOGT[f] = \left\lfloor 2560 \log_{10}\left(1 + \frac{f}{64}\right) + \frac12 \right\rfloor,

which is 10 log10(v) in units of 1/256 dB. START sets the estimate to -32768, meaning no estimate.

The CLOSE token leaves with ARG_SNR = the estimate of the last DATA token of the context, which is the symbol energy to noise density ratio Es/N0 of the last segment in signed 1/256 dB. plk_out places it in the record header unchanged.

The tables RECIP and LOGT are generated into rtl/plk_llr_recip.v and rtl/plk_llr_log.v by the script rtl/plk_pil_tables.py.

Pipeline and state
------------------

A token presented to plk_llr in cycle t leaves on llr_tok_valid in cycle t + 11, whatever its type. The energy and amplitude products, the noise power, the table lookups, the scale product, the LLR product, the rounding and the saturation each take their own stages. The SNR estimates (16 bits per context) are flops. They are written and read in the same pipeline stage, so a CLOSE token always sees the estimate of the DATA token before it.

Ports
-----

==============  ===  ===========  ====================================================
Port            Dir  Width        Meaning
==============  ===  ===========  ====================================================
cpi_tok_valid   in   1            Token from plk_cpi, at most one per cycle
cpi_tok         in   TOK_W        Token
llr_tok_valid   out  1            Token to plk_out, at most one per cycle
llr_tok         out  TOK_W        Token
==============  ===  ===========  ====================================================
