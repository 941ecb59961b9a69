Timing recovery
===============

The timing stage (plk_tim) turns the 4-sample-per-symbol output of plk_mf into one sample per symbol. It estimates the symbol timing without data aid from the symbol-rate spectral line of the squared magnitude, over blocks of 64 symbols, and interpolates each symbol with a cubic Farrow interpolator. Each estimate is applied from the next block on. The first blocks are timed from acquisition's t_sync. The stage emits one strobe per symbol and numbers the strobes, and the number never slips against the symbol stream.

The arithmetic below is exact. ``a >> k`` is an arithmetic right shift, which rounds toward minus infinity, and ``sat16(a)`` limits a to the range -32768 to 32767. Every operation on a complex value applies to I and Q separately unless stated otherwise.

Tokens
------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Input token
     - Action
   * - START
     - Initializes the context's row from the rate code (CFG_RATE_LSB of the configuration) and the t_sync fraction (ARG_TFRAC_LSB), and is forwarded unchanged.
   * - DATA, ARG_PRESENT_BIT set
     - Processes one sample as described below.
   * - DATA, ARG_PRESENT_BIT clear
     - Changes no state and leaves as a DATA token without a strobe.
   * - CLOSE
     - Forwarded unchanged.

Every DATA token leaves with the type, context id, channel and frame of its input token. When the token carries a strobe, ARG_PRESENT_BIT is set, ARG_SMP_LSB holds the interpolated symbol and ARG_SYMIDX_LSB holds the strobe index k. Otherwise the argument is zero. Because every DATA token carries at most one sample, at most one strobe leaves per token.

Strobe position
---------------

Number the present samples of a context x[n] from n = 0, the first present sample after START. The row holds the position T of the next strobe in units of 1/4096 sample on this scale, the strobe index k (16 bits, wrapping), the line accumulators Re and Im, a flag ``on`` and the three previous samples.

The START token sets

.. math::

   T = 20 \cdot 4096 + \left((16\,\varphi - 8192) \gg r\right),

where phi is the t_sync fraction (0 to 255, in 1/256 channel sample) and r is the rate code. It also sets k = 0, Re = Im = 0 and on = 0, and clears the sample history (x[n] = 0 for n < 0).

For each present sample x[n], in this order:

1. Strobe test. A strobe is emitted when 4096 (n - 2) <= T < 4096 (n - 1). Its fraction is mu = T - 4096 (n - 2), from 0 to 4095, and it interpolates between x[n - 2] and x[n - 1].
2. Line accumulation. If on = 1, add the squared magnitude p = (x_I^2 + x_Q^2) >> 8 to the accumulators according to n mod 4: Re += p at 0, Im -= p at 1, Re -= p at 2 and Im += p at 3.
3. Strobe advance. On a strobe, T += 4 x 4096.
4. Block end. On a strobe with on = 1 and k mod 64 = 7, compute the timing estimate from Re and Im (below) and add its correction to T. Then set Re = Re - (Re >> 1) and Im = Im - (Im >> 1).
5. Start of estimation. On the strobe with k = 7, set on = 1.
6. Strobe count. On a strobe, k = (k + 1) mod 2^16 after the strobe has been emitted with its own index k.

Block b therefore holds the samples after the strobe with index 64b + 7 up to and including the sample of the strobe with index 64b + 71, and its estimate moves every strobe from index 64b + 72 on. Because the line keeps half its value at each block end, the estimate of block b weighs the lines of blocks b, b - 1, b - 2 and so on with 1, 1/2, 1/4 and so on. The averaging removes most of the timing jitter of a single 64-symbol block. Without it, the unit test's low-SNR bursts at 20 ksym/s lost about 0.5 dB of symbol SNR at Eb/N0 = 6.8 dB. Its cost is a lag under symbol-clock drift, given in the section on drift below.

Between blocks the strobes are exactly 4 samples apart. Across a block end the spacing is 3 to 5 samples, so a 4-sample period can hold 0, 1 or 2 strobes, and the correction can never move a strobe onto a sample that has already passed.

The hardware keeps T - 4096 n in 20 bits and n mod 4, which is all that the steps above need.

Timing estimate
---------------

Re + j Im is the spectral line of the squared magnitude at the symbol rate, summed over the block and, through the halving at each block end, over the earlier blocks. Its angle is computed with a fully pipelined vectoring CORDIC:

1. If Re < 0, set X = -Re, Y = -Im and Z = 32768. Otherwise set X = Re, Y = Im and Z = 0.
2. Let A be the bitwise OR of X and (Y if Y >= 0, else -Y - 1), L the bit length of A (0 when A = 0) and s = max(0, L - 20). Set X = X >> s and Y = Y >> s, so that 0 <= X < 2^20 and -2^20 <= Y < 2^20.
3. For i = 0 to 13, with the values of X and Y before the step on the right-hand side: if Y >= 0, X = X + (Y >> i), Y = Y - (X >> i) and Z = Z + A_i, otherwise X = X - (Y >> i), Y = Y + (X >> i) and Z = Z - A_i. Z is taken modulo 2^16.

The constants A_i = floor(65536 atan(2^-i) / (2 pi) + 1/2) are 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3 and 1. Z is then the angle of Re + j Im in units of 2^-16 turn. X and Y stay within 23 bits.

Because the squared magnitude peaks at the symbol centres, the centres lie at est = ((-Z) mod 65536) >> 2 modulo 4 samples, in units of 1/4096 sample (0 to 16383). The estimate is unwrapped against the present strobe position, which gives the offset

.. math::

   d = \left((\mathrm{est} - (T \bmod 16384) + 8192) \bmod 16384\right) - 8192

from -8192 to 8191. The correction is d limited to a quarter symbol,

.. math::

   c = \min(\max(d, -4096), 4096),

and T += c. T is taken after step 3 of the sample.

The limit keeps the index on the pilot grid at low SNR. The first block has no earlier lines to average with, and at Eb/N0 = 6.8 dB and roll-off 0.25 its estimate can be off by nearly half a symbol. Without the limit the grid would follow that estimate in full, and the next, correct estimate would then lie more than half a symbol away and unwrap onto the neighbouring symbol, which moves the grid by a whole symbol against the index. With the limit, a grid that is at most a quarter symbol off is pulled back by any later estimate that is itself within a quarter symbol, so the index can only slip when two blocks in a row are off by more than a quarter symbol. The limit costs two things. A t_sync error of more than a quarter symbol takes two blocks to remove, and the limit bounds the drift that the grid can follow (see below).

The accumulators are held in 36 bits. A block adds less than 2^33 in magnitude, so with the halving they stay below 2^34 and cannot overflow.

Symbol-clock drift
------------------

A drift e means that the burst's symbol period is (1 + e) times the nominal period, so that its symbol centres move by e symbol per symbol against the strobe grid. plk_tim follows a symbol-clock drift of up to 2 x 10^-4 symbol per symbol in either direction. At that drift the strobes lag the symbol centres by 0.026 symbol on average and by 0.032 symbol just before a correction, derived below. You must keep the drift of the bursts within this figure, and the chain test (make test-chain) runs at it. A LEO link at a 1.6 GHz-class carrier needs far less. Doppler of 48 kHz shifts the symbol clock by 3 x 10^-5, and a Doppler rate of 1 kHz/s moves it by less than 10^-6 over a burst.

The lag follows from the averaging. After normalization the estimate at the end of block b weighs blocks b, b - 1, b - 2 and so on with 1/2, 1/4, 1/8 and so on, and their centres lie 32, 96, 160 and so on symbols before the block end. The estimate therefore describes the symbol centres as they were 96 symbols earlier on average. It then moves the next 64 strobes, while the centres move on by another 64 e. The grid lags by 96 e just after a correction and by 160 e just before the next one, 128 e on average, and each correction is 64 e on average.

The lag grows with the drift, and its timing error adds to the jitter of the estimate. At 10^-3 it is 0.13 symbol on average. Near 3 x 10^-3 the lag before a correction, 160 e, approaches half a symbol, and noise can then move the grid by a whole symbol against the index k, which plk_pil sees as a pilot block in the wrong place. Above 4096 / (64 x 16384) = 1/256 symbol per symbol the grid cannot follow at all, because each correction is limited to a quarter symbol.

Cubic Farrow interpolator
-------------------------

The interpolator is the cubic convolution kernel with parameter -1/2 in Farrow form. With a = x[n-3], b = x[n-2], c = x[n-1] and d = x[n]:

.. math::

   w_3 = -a + 3b - 3c + d, \quad w_2 = 2a - 5b + 4c - d, \quad w_1 = c - a, \quad w_0 = 2b .

With rnd(v) = (v + 2048) >> 12, the symbol is

.. math::

   h_2 = \mathrm{rnd}(w_3 \mu) + w_2, \quad
   h_1 = \mathrm{rnd}(h_2 \mu) + w_1, \quad
   h_0 = \mathrm{rnd}(h_1 \mu) + w_0, \quad
   y = \mathrm{sat16}\left((h_0 + 1) \gg 1\right).

At mu = 0 the symbol is b and at mu = 4096 it would be c. Every intermediate value fits in 24 bits and is exact.

Symbol index and t_sync
-----------------------

Symbol j of the burst (j = 0 for the first sync-word symbol) is centred at t_sync + (j + 1/2) T_s in the waveform chapter. The START token's frame is the first data frame F_0 = t_sync_frame - 32 x 2^r. Taking the delays of the halfband stages and of the matched filter into account (rotator and matched-filter chapters), sample n of plk_tim is centred at channel sample F_0 + 2^r (n - 18) + 2, so symbol j is centred at sample

.. math::

   n_j = 52 + 4j + \frac{\varphi / 256 - 2}{2^r} .

The initial T is n_(-8) in units of 1/4096 sample. The first strobe (k = 0) therefore lands on the symbol 8 periods before the sync word, and **the strobe with index k = 8 lands on sync-word symbol 0**. In general the strobe with index k carries burst symbol k - 8, modulo 2^16, before and after every block correction and every Farrow wrap. This holds as long as the t_sync from acquisition is within half a symbol of the truth and the grid never drifts half a symbol from the symbol centres (see the correction limit above). A grid that does moves the strobes by one symbol against the index, which plk_pil sees as a sync word or pilot block in the wrong place. The first block begins half a symbol before the sync word and ends with the strobe k = 71, so the preamble's down-chirps reach the estimate only through the tails of the matched filter.

Pipeline and state
------------------

A token presented to plk_tim in cycle t leaves on tim_tok_valid in cycle t + 10, whatever its type. The context's state is held in three one-read one-write RAMs, each with one row per context. The strobe position is written last, after the CORDIC, so the estimate of a block is in place for the context's next token, which comes at least CTX_REVISIT = 32 cycles later.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - State per context
     - Bits
     - Read and write cycles
   * - x[n-1], x[n-2], x[n-3], k, on, n mod 4
     - 115
     - read in t, written in t + 2
   * - Re, Im
     - 72
     - read in t + 2, written in t + 4
   * - T - 4096 n
     - 20
     - read in t, written in t + 23

The squared magnitude, the three Farrow products and the CORDIC are registered stage by stage. The CORDIC runs one iteration per cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 15 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - mf_tok_valid
     - in
     - 1
     - Token from plk_mf
   * - mf_tok
     - in
     - TOK_W
     - Token
   * - tim_tok_valid
     - out
     - 1
     - Token to plk_pil
   * - tim_tok
     - out
     - TOK_W
     - Token

Checks
------

The bound checker (dv/checkers/plk_tim_chk.sv) asserts the input spacing, the fixed latency and an unchanged header. For every context it asserts that a strobe leaves only on a token that carried a sample, that the strobe index starts at 0 after START and grows by exactly one per strobe, and that strobes are 3 to 5 samples apart. It covers strobe spacings of 3 and 5 samples, which are the two directions of a Farrow wrap. The stage is tested with plk_rot and plk_mf against the reference model (see the rotator chapter). The test's slip scenario replays a recorded burst at 20 ksym/s, roll-off 0.25 and Eb/N0 = 6.8 dB (dv/tests/cases/tim_slip_burst.hex) whose first block estimate is 0.45 symbol off. In every later block of 64 strobes it requires the differential decisions to correlate better with symbol k - 8 than with symbols k - 7 and k - 9. Without the correction limit the strobes from k = 136 on carry symbol k - 7.
