Pilot processing and carrier estimation
=======================================

The pilot stage (plk_pil) finds the sync word in each burst's symbol stream, which fixes the symbol index against the pilot grid. It then measures the phase of every pilot block, estimates the carrier frequency and Doppler rate, sends them back to plk_rot, and decides the frame at which the burst ends. Like the earlier stages it is stall-free, accepts one token every 4 cycles and keeps one state row per context. Its output goes to the carrier interpolator (plk_cpi), which applies the phase correction.

The arithmetic below is exact. A model that follows it reproduces every output token, update and end report from the input tokens.

Notation
--------

``a >> k`` is an arithmetic right shift. ``rnd(a, k)`` is ``(a + 2^(k-1)) >> k`` for k of 1 or more and a itself for k = 0. ``wrap16(a)`` is a modulo 2^16 taken as a signed value in -32768 to 32767, and ``satN(a)`` limits a to the signed N-bit range. Every operation on a complex value applies to I and Q separately unless stated otherwise. Phases are in turns, with 2^16 or 2^32 to one turn as stated.

The following values come from the configuration in the START token:

======  ==========================================================================
Name    Meaning
======  ==========================================================================
r       Rate code, 0 (160 ksym/s) to 3 (20 ksym/s)
FPS     Frames per symbol, 4 x 2^r
PL      Pilot block length, 8 or 16
PS      Data symbols per full segment
N       Payload, data symbols in the burst
W       32-bit sync word, bit 31 sent first
F_0     Acquisition frequency word from ARG_FREQ
======  ==========================================================================

Burst grid
----------

A symbol y is the sample of a DATA token whose ARG_PRESENT_BIT is set, with I and Q as signed 16-bit values, and its index n is the token's ARG_SYMIDX field. Once the sync word has been found with its last symbol at index n_s, each later symbol has the position q = n - n_s - 1. You count positions as follows:

* Pilot block 0 holds q = 0 to PL - 1.
* Segment k (k = 1 to K, with K = ceil(N / PS)) holds L_k data symbols, where L_k = PS for k < K and L_K = N - (K - 1) PS. Data symbol j of segment k is at q = PL + (k - 1)(PS + PL) + j.
* Pilot block k follows the data of segment k and holds PL symbols. It closes segment k.

The token that carries the last symbol of pilot block k completes the block, and its frame is f_k. The centre of pilot block k lies between its symbols PL/2 - 1 and PL/2. Two neighbouring block centres are Delta_k = L_k + PL symbols apart, where Delta_k belongs to the segment between them.

Tokens
------

=======  ===================================================================================================
Input    Action
=======  ===================================================================================================
START    Initializes the context's row from the configuration and F_0, and is forwarded unchanged.
DATA     Updates the shadow oscillator and, if it carries a symbol, the sync search or the pilot grid. It is forwarded with the internal argument below, or discarded once the burst has ended.
CLOSE    Forwarded with ARG_FEST and ARG_REST filled in. Every other field is unchanged.
=======  ===================================================================================================

A forwarded DATA token keeps the type, context id, channel and frame of its input token. Its argument carries the following internal fields, all others zero:

==========  =====  ==========================================================================================
Bits        Name   Meaning
==========  =====  ==========================================================================================
31:0        smp    The symbol, as received
32          pres   ARG_PRESENT_BIT, as received
34:33       kind   0 nothing for plk_cpi, 1 data symbol, 2 completes pilot block k of 1 or more
50:35       phs    kind 1: shadow phase of the token. kind 2: phase Psi_(k-1) of the previous block, modulo 2^16
74:51       nu     kind 2: frequency nu_k of segment k, signed
94:75       curv   kind 2: curvature c_k, signed
118:95      msum   kind 2: M_(k-1) + M_k, unsigned
147:119     esum   kind 2: E_(k-1) + E_k, unsigned
==========  =====  ==========================================================================================

The token that completes pilot block 0 has kind 0.

Sync search
-----------

While the context is searching, every symbol of index n updates a differential decision. With y' the previous symbol of the context (zero before the first one after START),

.. math::

   d_n = y_I\, y'_I + y_Q\, y'_Q, \qquad h_n = (d_n < 0).

A 31-bit register H, cleared by START, becomes ``((H << 1) | h_n) mod 2^31``. The differential pattern of the sync word is ``P = (W xor (W >> 1)) mod 2^31``, and the metric is the number of agreements

.. math::

   m_n = 31 - \mathrm{popcount}(H \oplus P).

The search takes the first symbol in the window SYNC_FIRST = 31 <= n <= SYNC_LAST = 63 with m_n >= SYNC_THRESH = 28. That symbol is the last symbol of the sync word, n_s = n, and the next symbol has position q = 0. If the symbol with n = SYNC_LAST passes without a hit, the burst ends as truncated with the code "sync not found", and the frame of that token is the end frame.

plk_tim puts sync-word symbol 0 on strobe index 8, so a burst on time hits at n = 39, and the window allows for 8 symbols of early and 24 symbols of late timing. The differential metric does not depend on the carrier phase and loses little to a residual of 0.25 bin at any symbol rate. With random symbols the chance of a false hit is 2.3 x 10^-6 per position.

Every searched symbol is also written to the context's sync buffer, a ring of 32 symbols addressed by n modulo 32. Because plk_tim numbers the first strobe after START 0 and the earliest hit is at n = 31, every entry that the read-back below uses has been written by the same burst. The buffer is not cleared at START, so a symbol stream that starts at a higher index would read entries left by an earlier burst.

Sync correlation
----------------

After the hit, the next 16 DATA tokens of the context, with or without a symbol, each read two sync-word symbols back from the sync buffer, in order, so that the token t = 1 to 16 reads sync symbols i = 2t - 2 and 2t - 1 at buffer address (n_s - 31 + i) mod 32. With s_i = +1 where bit 31 - i of W is 0 and -1 otherwise, the two halves of the sync word give

.. math::

   H_1 = \sum_{i=0}^{15} s_i\, y_i, \qquad H_2 = \sum_{i=16}^{31} s_i\, y_i + P_0,

where P_0 is the pilot sum of block 0 below. Block 0 cannot complete before the read-back ends, because its PL symbols take at least 28 tokens.

Pilot blocks
------------

For every pilot block k, the symbols of the block give the pilot sum and the block energy

.. math::

   P_k = \sum y, \qquad E_k = \left(\sum (y_I^2 + y_Q^2)\right) \gg 8.

P_k and E_k are exact (21 and 28 bits).

CORDIC
------

Two fully pipelined vectoring CORDICs measure angles. The input vector (a, b) is first scaled by ``norm24``: both values are shifted right by the smallest s >= 0 that brings them into the signed 24-bit range. Then, with x, y held in 26 bits and the angle z in 16 bits modulo 2^16:

1. If x < 0, set x = -x, y = -y and z = 32768. Otherwise z = 0.
2. For i = 0 to 15: if y >= 0, set x = x + (y >> i), y = y - (x >> i), z = z + ATAN[i]. Otherwise set x = x - (y >> i), y = y + (x >> i), z = z - ATAN[i]. Both updates use the old x and y.

The angle is wrap16(z) in 2^-16 turn, and the magnitude is x, which is the vector length times the gain G = 1.646760. ATAN[i] = floor(2^16 atan(2^-i) / (2 pi) + 1/2) is:

====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
0     1      2      3      4      5      6      7      8      9      10     11     12     13     14     15
8192  4836   2555   1297   651    326    163    81     41     20     10     5      3      1      1      0
====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

For pilot block k the first CORDIC takes P_k and gives the angle theta_k and the magnitude M_k.

Reciprocal table
----------------

Divisions by spacings use REC[D] = floor(2^21 / D + 1/2) for D = 1 to 1056, generated into rtl/plk_pil_rec.v by the script rtl/plk_pil_tables.py.

Shadow oscillator
-----------------

Each context keeps a copy of the part of plk_rot's oscillator that plk_pil itself has changed, delayed to the symbols that come out of the chain. It holds a phase phi (32 bits, 2^32 to one turn), a 48-bit frequency accumulator V and a rate word R, cleared by START, and it follows the rotator chapter's rule with the frequency word F' = V >> 16 relative to F_0:

1. If an update is pending and the token's frame equals its apply frame, set V = F'_new x 2^16 and R = R_new and clear it.
2. The token's shadow phase is phi.
3. Set phi = phi + F' modulo 2^32 and V = V + R.

An update sent for frame f_u is applied to the shadow at f_u + BEND_DELAY, with BEND_DELAY = 20 x 2^r frames, which approximates the delay from plk_rot's mixer through plk_rot's decimators, plk_mf and plk_tim. The value affects only accuracy, never the agreement with the model.

A data symbol leaves with phs = rnd(phi, 16) modulo 2^16. For pilot block k, with phi and F' taken at the token that carries the block's symbol PL/2,

.. math::

   \Phi_k = \mathrm{rnd}\left(\varphi - F' \cdot 2^{r+1},\ 16\right) \bmod 2^{16},

is the shadow phase at the block centre.

Known phase bends
-----------------

Each update to plk_rot bends the phase of the symbols that follow it. Adding the shadow phase removes the bend, so that the block phase

.. math::

   \Psi_k \equiv \theta_k + \Phi_k \pmod{2^{16}}

follows the smooth carrier of the burst as seen through the START frequency F_0 alone. Ψ is kept unwrapped as a signed 32-bit value in 2^-16 turn. plk_cpi restores the bend of every data symbol from its phs field.

Frequency of segment 0
----------------------

When pilot block 0 completes, Ψ_0 = sign-extended wrap16(θ_0 + Φ_0), and the second CORDIC measures the angle α of the sync correlation product

.. math::

   Q = H_2' \cdot \overline{H_1'},

where H_1' and H_2' are H_1 and H_2 shifted right together by the smallest s >= 0 that brings all four values into the signed 16-bit range. The two halves lie D_0 = 16 + PL/2 symbols apart, so

.. math::

   \nu_0 = \mathrm{rnd}(\alpha \cdot REC[D_0],\ 13)

in 2^-24 turn per symbol. This is unambiguous up to 417 Hz at 20 ksym/s, well beyond the acquisition residual of 0.25 bin.

Squared-symbol frequency
------------------------

Within segment k, the data symbols are squared to remove the modulation,

.. math::

   z = \left((y_I^2 - y_Q^2) \gg 12,\ (y_I y_Q) \gg 11\right),

and summed over sub-blocks of 8 data symbols, Z_j for data symbols 8j to 8j + 7. A trailing partial sub-block is not used. At the end of each sub-block j of 1 or more, with s the smallest value >= 0 that brings the four values of Z_j and Z_(j-1) shifted right by s into the signed 16-bit range, a = Z_j >> s and b = Z_(j-1) >> s,

.. math::

   S \mathrel{+}= \left(a_I b_I + a_Q b_Q,\ a_Q b_I - a_I b_Q\right) \cdot 2^{2s}.

S is cleared at the start of every segment and held in 51 bits. When pilot block k completes, the second CORDIC measures the angle β of S, and the segment's squared-symbol frequency is ν_sq = β x 16 in 2^-24 turn per symbol, or zero when S is zero. Squaring doubles the phase and the lag is 8 symbols, so ν_sq is unambiguous up to 1/32 of the symbol rate, 625 Hz at 20 ksym/s.

Pilot phase and segment frequency
---------------------------------

When pilot block k of 1 or more completes, the measured phase is w_k = θ_k + Φ_k modulo 2^16. Its 2 pi branch is chosen against a prediction, which adds the squared-symbol estimate of the segment's residual to the frequency that plk_rot is running, from the shadow word F' of the completing token:

.. math::

   \nu_{pred} = (F' \gg (6 - r)) + \nu_{sq}, \qquad
   \hat\Psi_k = \Psi_{k-1} + \mathrm{rnd}(\nu_{pred}\, \Delta_k,\ 8).

Then

.. math::

   e_k = \mathrm{wrap16}(w_k - \hat\Psi_k), \qquad \Psi_k = \hat\Psi_k + e_k.

The prediction must use the whole of ν_sq. The sync-word estimate ν_0 leaves a residual of a few tens of hertz at low SNR, and at 20 ksym/s with Δ = 272 a residual above 37 Hz turns the phase by more than half a turn across the segment. A branch chosen wrongly also steers plk_rot to the wrong frequency, so every later block of the burst would follow it and the burst would fail as a whole.

The segment frequency and, for k >= 2, the curvature are

.. math::

   \nu_k = \mathrm{sat24}\left(\mathrm{rnd}((\Psi_k - \Psi_{k-1})\, REC[\Delta_k],\ 13)\right), \qquad
   c_k = \mathrm{sat20}\left(\mathrm{rnd}((\nu_k - \nu_{k-1})\, REC[\Delta_{k-1} + \Delta_k],\ 13)\right),

in 2^-24 turn per symbol and 2^-32 turn per symbol squared. c_k is zero when k = 1 or when the configuration selects linear interpolation. ν_k is the mean frequency of segment k and c_k is the second divided difference of Ψ over blocks k - 2, k - 1 and k.

The block's token leaves with kind 2, phs = Ψ_(k-1) modulo 2^16, nu = ν_k, curv = c_k, msum = M_(k-1) + M_k and esum = E_(k-1) + E_k.

Rate
----

The rate word R_k is zero up to block 1. From block 2 on, the measured rate is

.. math::

   R_{meas} = \mathrm{rnd}\left((\nu_k - \nu_{k-1})\, REC[\Delta_{k-1} + \Delta_k],\ 2r\right)

in the rotator's units of 2^-16 frequency LSB per frame, limited to the signed 32-bit range. It is smoothed over pilot blocks and limited to the rate range of the specification, plus and minus 1 kHz/s:

.. math::

   R_k = \mathrm{clip}\left(R_{k-1} + ((R_{meas} - R_{k-1}) \gg g_k),\ -R_{MAX},\ R_{MAX}\right), \qquad R_{MAX} = 687194,

where clip limits a value to the range given, R_MAX is the largest word that does not exceed 1 kHz/s, and the difference is formed without overflow. The smoothing shift g_k depends on the symbol rate, the spacing and the SNR of pilot block k. The noise of R_meas grows with the square of the symbol rate, falls with the square of the spacing and falls with the square root of the SNR, so g_k is chosen to keep the noise of R_k about equal in every case. From M_k and E_k, the same values as in the pilot-energy test (see End of burst),

.. math::

   D_k = 694 \cdot PL \cdot E_k - M_k^2

is the block's noise energy in the scale of M_k^2 (694 is 256 G^2 rounded). With bl(x) the number of binary digits of x,

.. math::

   q_k = \begin{cases} \mathrm{bl}(M_k^2) - \mathrm{bl}(D_k) & D_k > 0 \\ 31 & D_k \le 0 \end{cases}, \qquad
   a_k = (q_k + 2 \log_2 PL - 11) \gg 1,

so that q_k is about log2 of the pilot SNR and a_k falls by one for every 6 dB less SNR. Then

.. math::

   g_k = \mathrm{clip}\left(2\,(13 - r - b_k) - 1 - a_k,\ 1,\ 15\right),

with b_k the number of binary digits of Δ_(k-1) + Δ_k (7 for 80 to 127, 10 for 512 to 1023, 11 for 1024 to 1056). g_k grows by 2 for every doubling of the symbol rate and for every halving of the spacing. At Eb/N0 = 7.39 dB, where q_k is near 3, some values are:

==============  ===========  ======  ====  ====
Symbol rate     PS + PL      b_k     a_k   g_k
==============  ===========  ======  ====  ====
20 ksym/s       256 + 16     10      0     1
20 ksym/s       32 + 8       7       -1    6
80 ksym/s       128 + 8      9       -1    6
160 ksym/s      32 + 8       7       -1    12
160 ksym/s      512 + 16     11      0     3
==============  ===========  ======  ====  ====

b_k follows the spacings of the two segments actually measured, so the short last segment of a burst can give its last block a larger shift. With a shift of g_k, R_k follows a true Doppler rate over about 2^g_k blocks. At low SNR and high symbol rates that is longer than a burst, so R_k stays near zero and the per-block frequency updates carry the Doppler rate. Over one segment at 160 ksym/s a rate of 1 kHz/s moves the frequency by less than 3.5 Hz, which the next update removes.

Updates to plk_rot
------------------

After pilot block k completes, plk_pil sends one update with pil_upd_frame = f_k + LAMBDA (LAMBDA = 16), pil_upd_freq = F_0 + F'_new and pil_upd_rate = R_k, where

.. math::

   F'_{new} = \nu_k \cdot 2^{6 - r}

(ν_0 for block 0, so R_0 = 0). The same F'_new and R_k become the context's pending shadow update with apply frame f_k + LAMBDA + BEND_DELAY. pil_upd_valid rises 38 cycles after the completing token entered plk_pil, well inside the 473 cycles allowed by the rotator chapter.

End of burst
------------

A pilot block k of 1 or more is bad when its phase error is larger than a quarter turn or its pilots carry too little coherent energy:

.. math::

   \mathrm{bad}_k = \left(|e_k| > 16384\right) \lor \left(M_k^2 < 320 \cdot PL \cdot E_k\right).

The second term is the pilot-energy test, which is exact in integers. M_k is G times the length of P_k and E_k is the block energy over 256 (M_k^2 and 320 PL E_k take up to 48 bits), so the test asks whether the coherent share u_k = |P_k|^2 / (PL Σ|y|^2) of the block energy is below 320 / (256 G^2) = 0.461. Equivalently, the coherent pilot energy |P_k|^2 / PL is below 0.855 times the block's own noise estimate, the energy about the pilot mean Σ|y - P_k / PL|^2. Because both sides come from the same block, the test does not depend on the gain of the chain.

=================  ===========================================================================================  ================
Code               Condition                                                                                    End frame
=================  ===========================================================================================  ================
END_COMPLETE       Pilot block K completes                                                                      f_K
END_TRUNC_SYNC     The symbol with n = SYNC_LAST passes without a sync hit                                      that token's frame
END_TRUNC_LOCK     bad_(k-1) and bad_k, k >= 2                                                                  f_k
=================  ===========================================================================================  ================

When block K completes and blocks K - 1 and K are both bad, END_COMPLETE is reported. The deciding token is forwarded (with kind 2 if it completes a block, so that plk_cpi reads out segment k), and pil_end_valid pulses with the context id, the end frame and the code. Every later DATA token of the context is discarded until the next START. A context reports at most one end per burst, and a burst closed by plk_ctx before any decision reports none.

When a burst stops transmitting, the pilot blocks that follow hold noise alone. For complex Gaussian noise u_k follows a beta distribution with parameters 1 and PL - 1, so such a block passes the energy test with a probability of 0.539^(PL-1), 0.013 at PL = 8 and 9.4 x 10^-5 at PL = 16, and it is bad unless it also passes the phase test, which halves that. Counting from the first pilot block that holds no symbol of the burst, the context therefore ends at that block's successor in nearly every case, and it ends by the fourth such block except with a probability of about 1.3 x 10^-4 at PL = 8 and below 10^-8 at PL = 16. The bound that tests check is the fourth block.

At Eb/N0 = 7.39 dB, the operating point of the BER target, a pilot block with signal has u_k near 0.85 and falls below 0.461 with a probability near 10^-6 at PL = 8 and far below it at PL = 16, and a phase error beyond a quarter turn is rarer still. Two bad blocks in a row are needed, so a burst that is still transmitting is ended falsely with a probability far below 10^-10 per pilot block. At lower Eb/N0 the rate grows quickly, to about 10^-4 per block at 5.89 dB for a single block at PL = 8.

The CLOSE token leaves with ARG_FEST = F_0 + F'_new of the last update sent (F_0 if none was sent) and ARG_REST = the rate word of that update (zero if none).

Pipeline and state
------------------

A token presented to plk_pil in cycle t leaves on pil_tok_valid in cycle t + 38 if it is not discarded, and the update and end report that it causes leave in the same cycle. Tokens keep their order. The input must respect the contract's spacing of TOKEN_GAP = 4 cycles between tokens and CTX_REVISIT = 32 cycles between tokens of one context.

The first six stages read the context's row, step the shadow oscillator, form the symbol products, make the search and grid decisions and write the row back in cycle t + 5. The sync buffer is read in cycles t + 1 and t + 2. Pilot sums and the frequency vector then pass through the two CORDICs (17 stages each) and through three two-stage products in the estimator, each followed by a rounding stage. A fourth two-stage product forms M_k^2 beside the first one, and the pilot-energy test and q_k follow it in the middle stages. The estimator reads the block results in cycle t + 24 and writes them in cycle t + 37. A pending update that the estimator writes in the cycle in which a token of the same context reads it is passed to that token directly. The token and the fields that the estimator uses only at its last stage are not shifted along the pipeline but wait in a one-read one-write RAM of 16 words, the fields that its middle stages use wait in eight slots of flops, and the block results read in cycle t + 24 wait in four. A slot is reused 16, 8 or 4 tokens later, at least 64, 32 or 16 cycles on, which is after its last read in cycle t + 37. The spacing reciprocal REC[Δ_k] and the sum reciprocal REC[Δ_(k-1) + Δ_k] are read from one table in consecutive cycles.

======================================================  ==============================================  =====
State per context                                       Storage                                          Bits
======================================================  ==============================================  =====
Configuration, F_0, search, grid, sums and oscillator   one-read one-write RAM row                        722
Sync buffer, 32 symbols                                 one-read one-write RAM, two reads per token      1,024
Block results (Psi, nu, M, E, lock, last update)        one-read one-write RAM row                        174
Pending shadow update (frame, frequency, rate)          one-read one-write RAM, valid bits in flops        96
End flags                                               flops                                                1
======================================================  ==============================================  =====

Every multiply is registered, and products wider than 16 x 16 bits are split into two partial products over two stages. The reciprocal table and the CORDIC angles are constants.

Ports
-----

==============  ===  ===========  ====================================================
Port            Dir  Width        Meaning
==============  ===  ===========  ====================================================
tim_tok_valid   in   1            Token from plk_tim
tim_tok         in   TOK_W        Token
pil_tok_valid   out  1            Token to plk_cpi
pil_tok         out  TOK_W        Token
pil_upd_valid   out  1            Update pulse to plk_rot
pil_upd_id      out  ID_W         Context of the update
pil_upd_frame   out  FRAME_W      Frame at which plk_rot applies it
pil_upd_freq    out  FREQ_W       New absolute frequency word
pil_upd_rate    out  RATE_W       New rate word
pil_end_valid   out  1            End report pulse to plk_ctx
pil_end_id      out  ID_W         Context that ended
pil_end_frame   out  FRAME_W      End frame
pil_end_code    out  END_CODE_W   END_COMPLETE, END_TRUNC_SYNC or END_TRUNC_LOCK
==============  ===  ===========  ====================================================
