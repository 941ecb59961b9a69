Carrier rotation and decimation
===============================

The rotator (plk_rot) is the first stage of the demodulation chain. It removes the carrier offset of each burst with a numerically controlled oscillator (NCO) and decimates the channel samples with 0 to 3 halfband stages, so that every later stage sees 4 samples per symbol. Frequency and frequency-rate updates from the pilot stage (plk_pil) replace the NCO terms at a stated frame. The unit is stall-free and has a fixed latency, and it keeps one state row per context.

The arithmetic below is exact. A model that follows it reproduces every bit of every output token from the input tokens and the updates.

Notation
--------

Every operation on a complex value applies to I and Q separately unless stated otherwise. ``a >> k`` is an arithmetic right shift, which rounds toward minus infinity, and ``sat16(a)`` limits a to the range -32768 to 32767. Frame numbers are 32 bits and wrap.

Tokens
------

Token types and layouts are those of the inter-unit contract (plk_defs.vh).

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Input token
     - Action
   * - START
     - Initializes the context's row and is forwarded unchanged.
   * - DATA
     - Carries one channel sample in ARG_SMP_LSB. It advances the NCO and the decimators and leaves with a new argument.
   * - CLOSE
     - Forwarded unchanged.

An output DATA token keeps the type, context id, channel and frame of its input token. Its argument is zero except for the decimated sample in ARG_SMP_LSB and the present flag ARG_PRESENT_BIT. When the flag is clear the sample field is zero.

NCO
---

Each context holds a 32-bit phase P, a 48-bit frequency accumulator F and a 32-bit rate word R, all two's complement except P, which is taken modulo 2^32. The frequency word of the contract is the upper 32 bits of F, in units of 640 kHz / 2^32 per channel sample. The rate word is in units of 2^-16 of that, added to F once per frame, so 1 kHz/s is about 687,000. Positive words mean that the burst lies above the channel centre.

The START token sets P = 0, F = ARG_FREQ x 2^16 and R = 0, where ARG_FREQ is the acquisition frequency word.

For each DATA token of frame f, in this order:

1. If an update for the context is pending and its frame equals f, set F = freq x 2^16 and R = rate from the update, and clear the pending update.
2. Use phase P for this token's sample.
3. Set P = (P + (F >> 16)) mod 2^32 and F = F + R, where R is sign-extended to 48 bits and F wraps in 48 bits.

The phase is therefore continuous across an update, and the first data token of a burst is mixed with phase 0.

Updates
-------

An update arrives as a pulse on pil_upd_valid with a context id, a frame, a frequency word and a rate word. Each context holds one pending update, and a later update for the same context replaces a pending one. The START token clears the pending update. An update is seen by a DATA token only if it arrived at least one clock cycle before that token was presented on chz_tok_valid. The bound checker asserts that no update arrives for a frame that the context has already processed.

The update for pilot block k takes effect at frame f_k + LAMBDA with LAMBDA = 16, where f_k is the frame of the token that completed the block. At the highest per-context token rate of one token every 32 cycles, the token of frame f_k + 16 cannot enter plk_rot earlier than 512 cycles after the token of frame f_k. The latency from plk_rot's input to plk_pil's input is 38 cycles (17 in plk_rot, 11 in plk_mf and 10 in plk_tim), so plk_pil must raise pil_upd_valid within 473 cycles of receiving the token that completes the pilot block.

Sine and cosine
---------------

The NCO uses the ten most significant bits of the phase, k = P >> 22 (0 to 1023). The mixing angle is

.. math::

   \theta = 2\pi \frac{k + 1/2}{1024},

which carries no mean phase offset. A quarter-wave table holds

.. math::

   S[j] = \left\lfloor 32767 \sin\left(2\pi \frac{j + 1/2}{1024}\right) + \tfrac12 \right\rfloor, \qquad j = 0 \ldots 255,

as unsigned 15-bit values (101 to 32767). With the quadrant q = k >> 8 and j = k mod 256, the cosine c and sine s are:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - q
     - c
     - s
   * - 0
     - S[255 - j]
     - S[j]
   * - 1
     - -S[j]
     - S[255 - j]
   * - 2
     - -S[255 - j]
     - -S[j]
   * - 3
     - S[j]
     - -S[255 - j]

The table is generated into rtl/plk_rot_sin.v by the script rtl/plk_rot_sin.py.

Mixer
-----

The channel sample x is multiplied by exp(-j theta):

.. math::

   u_I = \mathrm{sat16}\left((x_I c + x_Q s + 2^{14}) \gg 15\right), \qquad
   u_Q = \mathrm{sat16}\left((x_Q c - x_I s + 2^{14}) \gg 15\right).

Every product and sum is exact.

Halfband decimators
-------------------

The rate code r in the committed configuration (CFG_RATE_LSB of the START token's argument) is the number of halfband stages: r = 0 at 160 ksym/s, 1 at 80 ksym/s, 2 at 40 ksym/s and 3 at 20 ksym/s. Each stage halves the rate with the 7-tap halfband filter

.. math::

   h = \tfrac{1}{32}\,[-1,\ 0,\ 9,\ 16,\ 9,\ 0,\ -1],

which has unit gain at DC and needs no multiplier.

Number the inputs of a stage a[i] from i = 0, the first input after the START token, and treat a[i] for i < 0 as zero. The stage produces its output b[m] when input a[2m + 1] arrives:

.. math::

   S = -a[2m+1] + 9\,a[2m-1] + 16\,a[2m-2] + 9\,a[2m-3] - a[2m-5], \qquad
   b[m] = \mathrm{sat16}\left((S + 16) \gg 5\right).

The mixer output u[n] of the n-th data token (n = 0 for the first data token after START) feeds stage 1, stage 1 feeds stage 2 and stage 2 feeds stage 3. With n counted per context, the output sample of plk_rot is present on the token with n mod 2^r = 2^r - 1, and it is u[n] at r = 0 or the output of stage r otherwise. The state of all three stages is zero after START.

Timing through the decimators
-----------------------------

Output sample i of plk_rot (i = 0 for the first present output after START) is centred on channel sample

.. math::

   F_0 + 2^r i - 2^{r+1} + 2,

where F_0 is the frame of the first data token. The halfband stages add this delay, and the timing stage takes it into account.

Pipeline and state
------------------

A token presented to plk_rot in cycle t leaves on rot_tok_valid in cycle t + 17, whatever its type. Tokens keep their order and no token is dropped. The input must respect the contract's spacing: at least TOKEN_GAP = 4 cycles between any two tokens and at least CTX_REVISIT = 32 cycles between two tokens of one context.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - State per context
     - Bits
     - Storage
   * - P, F, R, rate code, frame count modulo 8
     - 117
     - one-read one-write RAM, read in cycle t, written in cycle t + 2
   * - Pending update (frame, frequency, rate)
     - 96
     - one-read one-write RAM, valid bits in flops
   * - Each halfband stage (inputs a[2m], a[2m-2], a[2m-1], a[2m-3], a[2m-5])
     - 160
     - one one-read one-write RAM per stage

Every multiply is registered. The sine table, the quadrant mapping, the mixer products, the rounding and each halfband stage have their own pipeline stages.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 15 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - chz_tok_valid
     - in
     - 1
     - Token from plk_chz
   * - chz_tok
     - in
     - TOK_W
     - Token
   * - pil_upd_valid
     - in
     - 1
     - Update pulse from plk_pil
   * - pil_upd_id
     - in
     - ID_W
     - Context of the update
   * - pil_upd_frame
     - in
     - FRAME_W
     - Frame at which the update takes effect
   * - pil_upd_freq
     - in
     - FREQ_W
     - New frequency word
   * - pil_upd_rate
     - in
     - RATE_W
     - New rate word
   * - rot_tok_valid
     - out
     - 1
     - Token to plk_mf
   * - rot_tok
     - out
     - TOK_W
     - Token

Checks and unit test
--------------------

The bound checker (dv/checkers/plk_rot_chk.sv) asserts the input spacing of TOKEN_GAP and CTX_REVISIT cycles, the fixed latency, an unchanged token header, unchanged START and CLOSE tokens, and the arrival of every update before its frame. It covers an applied update, an update in the same cycle as a token, and a present output at every rate code.

plk_rot, plk_mf and plk_tim are tested together by dv/unit/rot (targets test-rot at NUM_CTX = 64 and test-rot-ctx8 at NUM_CTX = 8). The testbench generates BPSK bursts with root-raised-cosine pulses, carrier offset, Doppler rate, symbol-clock drift, t_sync error and noise, drives them as tokens at the contract's spacing and compares every output token of all three stages with the reference model. It also checks that the differential decisions on the strobes match the transmitted symbols, with strobe k carrying symbol k - 8.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Scenario
     - Stimulus
     - Result at NUM_CTX = 64 and 8
   * - rates
     - Every rate code with both roll-offs, residual offsets within plus and minus 312.5 Hz, Doppler rate within plus and minus 1 kHz/s
     - All tokens equal the model, no symbol error
   * - wrap
     - Symbol-clock drift of 5e-4 to 6e-4 over 1,000 symbols, residual offsets at plus and minus 312.5 Hz
     - All tokens equal the model, one or two Farrow wraps per burst in both directions, no slip
   * - catch-up
     - Three contexts at 32-cycle spacing, updates every 37 to 53 frames, some arriving one cycle before their frame enters plk_rot
     - All tokens equal the model, 97 updates applied
   * - interleaved
     - Every context at once, amplitudes up to twice full scale, random updates
     - All tokens equal the model, full-scale outputs in every stage
   * - stale-update
     - An update for a frame past the end of a burst, then a new burst on the same context whose frames include that frame
     - All tokens equal the model, the new burst ignores the update
   * - sync-error
     - Every rate code with the t_sync handed to plk_tim wrong by up to 0.45 symbol
     - All tokens equal the model, no symbol error after the first block
   * - noise
     - Eight bursts at 20 ksym/s and Eb/N0 = 4 dB, 920 symbols each, coherent decisions with the carrier phase taken from the known symbols
     - Bit error rate 0.0126 at NUM_CTX = 64 and 0.0121 at NUM_CTX = 8 against 0.0125 in theory, limit 0.0152 (0.3 dB)
   * - reset
     - Reset in mid-traffic, then a START token in the first cycle after reset
     - All tokens equal the model, no symbol error
