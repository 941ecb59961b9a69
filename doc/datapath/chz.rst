Channelizer and sample ring
===========================

The channelizer (plk_chz) splits the input band into NUM_CH channels of 320 kHz with a 2x-oversampled polyphase filter bank. Every NUM_CH/2 input samples it computes one frame, which holds one complex sample per channel at 640 ksps. The frame is written into the sample ring, where acquisition and the demodulation chain read it, and a tag with the frame's timestamp and event counts is written beside it.

The arithmetic below is exact. A model that follows it reproduces every bit of every ring sample from the input samples and the coefficient writes.

Notation
--------

In this chapter N is NUM_CH and M = N/2 is the number of new input samples per frame. A complex value has a real part (I) and an imaginary part (Q), each a 16-bit two's complement integer, and every operation on a complex value is applied to I and Q separately unless stated otherwise. The following integer operations are used:

* ``a >> k`` is an arithmetic right shift, which rounds toward minus infinity.
* ``sat16(a)`` limits a to the range -32768 to 32767.
* ``rev(k)`` reverses the order of the log2(N) bits of k.

Frames
------

The input samples x[n] are numbered from n = 0, the first sample that plk_chz accepts after reset. Inserted overrun zeros are samples like any other and take a number. Frame f is formed from the M samples x[fM] to x[fM + M - 1], so its newest sample is x[n_f] with n_f = fM + M - 1. Samples with n < 0 are zero, which means that the first 23 frames after reset see a partly empty history.

The frame index f is 32 bits wide and wraps. Frames are written to the ring in index order.

Polyphase filter bank
---------------------

The prototype filter has 12N taps h[i], i = 0 to 12N - 1, each a signed 16-bit integer. The coefficient write address is the tap index i. Tap i belongs to branch p = i mod N and is tap r = i / N of that branch (integer division), so branch p holds h[p], h[p + N], ..., h[p + 11N].

The prototype must have the response that the interface chapter gives for start-up.

For frame f, branch p computes

.. math::

   \mathrm{acc}_p = \sum_{r=0}^{11} h[p + rN] \cdot x[n_f - p - rN]

for I and Q separately. Every product is exact, and the sum is held in 36 bits, which cannot overflow. The branch output is

.. math::

   v_p = \mathrm{sat16}\left((\mathrm{acc}_p + 2^{14}) \gg 15\right).

The newest sample x[n_f] meets h[0] in branch 0, x[n_f - 1] meets h[1] in branch 1, and so on down the whole prototype. This is the commutator order.

Phase correction
----------------

Because a frame advances by M = N/2 input samples, the mixing phase of every odd channel changes sign from one frame to the next. The filter bank removes this by rotating the branch outputs before the FFT. The FFT input for frame f is

.. math::

   u[q] = v_{(q + (f \bmod 2) M) \bmod N}, \qquad q = 0, \ldots, N - 1 .

In an even frame u[q] = v_q, and in an odd frame the two halves of the branch outputs are exchanged.

FFT
---

The FFT is an in-place radix-2 decimation-in-frequency transform with a positive exponent, so channel k is centred at +k x 320 kHz for k < N/2 and at (k - N) x 320 kHz otherwise. It runs log2(N) stages, s = 0 to log2(N) - 1, on an array X that starts as X[q] = u[q]. Stage s uses the span H = N / 2^(s+1). For every index a with (a mod 2H) < H, the pair X[a] and X[a + H] is replaced by

.. math::

   X'[a] &= (X[a] + X[a + H] + 1) \gg 1 \\
   D &= \mathrm{sat16}\left((X[a] - X[a + H] + 1) \gg 1\right) \\
   X'[a + H] &= \mathrm{sat16}\left((D \cdot W[(a \bmod 2H) \cdot 2^s] + 2^{14}) \gg 15\right)

where the first two lines are applied to I and Q separately and the third is the complex product, computed as

.. math::

   \mathrm{Re} &= \mathrm{sat16}\left((D_I W_I - D_Q W_Q + 2^{14}) \gg 15\right) \\
   \mathrm{Im} &= \mathrm{sat16}\left((D_I W_Q + D_Q W_I + 2^{14}) \gg 15\right).

X'[a] always fits in 16 bits, and D saturates only when X[a] = 32767 and X[a + H] = -32768. Each stage halves the signal, so the FFT scales by 1/N in all. Every butterfly multiplies by its twiddle, including W[0], which is slightly below one.

After the last stage, channel k is X[rev(k)]. That value is the ring sample of channel k for frame f, with I in bits [15:0] and Q in bits [31:16]. No further scaling or saturation is applied.

The twiddle table holds W[m] = exp(+j 2 pi m / N) for m = 0 to N/2 - 1 as two 16-bit signed parts, each rounded to the nearest integer of 32768 cos and 32768 sin (halves away from zero) and then limited to 32767. For N = 32 the table is:

====  =======  =======  ====  =======  =======
m     W_I      W_Q      m     W_I      W_Q
====  =======  =======  ====  =======  =======
0     32767    0        8     0        32767
1     32138    6393     9     -6393    32138
2     30274    12540    10    -12540   30274
3     27246    18205    11    -18205   27246
4     23170    23170    12    -23170   23170
5     18205    27246    13    -27246   18205
6     12540    30274    14    -30274   12540
7     6393     32138    15    -32138   6393
====  =======  =======  ====  =======  =======

For N = 16, W[m] is entry 2m of this table.

With the prototype scaled so that each branch sums to about 16384 (0.5), a tone at a channel centre leaves the filter bank at about half its input amplitude.

Coefficient banks and swaps
---------------------------

The coefficients are held in two banks. One bank is active and is used to compute frames, and plk_reg writes coefficients into the other bank (reg_coef_wr_valid, reg_coef_wr_addr, reg_coef_wr_data). A swap request (reg_swap_req) makes the inactive bank active for the first frame whose last input sample is accepted in a later cycle than the request. That frame is the swap frame, and every frame is computed from exactly one bank.

chz_swap_pending is high from the cycle after the request until the swap frame has been written to the ring, when chz_swap_cnt moves. The old bank is no longer read once the swap frame starts computing. plk_reg refuses coefficient writes and further swap requests while it is high, so the inactive bank never changes under a frame.

After reset both banks are unloaded. Every frame before the first swap frame is written to the ring as zeros in all channels. From the first swap frame on, frames are computed as above.

Memories
--------

================  =================================  ================  ==============================
Memory            Organization                       Bits at N = 32    Wrapper
================  =================================  ================  ==============================
Input history     512 x 32 (256 x 32 at N = 16)      16,384            plk_ram_1r1w
Coefficient bank  2 banks of 12N x 16                2 x 6,144         plk_ram_1r1w, one per bank
Sample ring       RING_DEPTH x N x 32                2,097,152         plk_ram_sp
Frame tags        RING_DEPTH x 80                    163,840           plk_ram_1r1w
================  =================================  ================  ==============================

The input history is a power of two deep and holds at least 12N + N/2 samples, so the samples of the next frame can be written while the MAC engine still reads the oldest samples of the current one. The branch outputs and the FFT working array are held in registers (2 x N x 32 bits).

Frame tags
----------

Every frame has a tag, which is written into the tag RAM at the same time as the frame's last ring sample.

=============  =====  =====================================================================
Field          Bits   Value for frame f
=============  =====  =====================================================================
timestamp      64     in_smp_time of x[n_f], the frame's last sample
swap count     8      Number of swap frames up to and including f, modulo 256
overrun count  8      in_smp_ovr_cnt of x[n_f]
=============  =====  =====================================================================

A frame is a swap frame when its swap count differs from that of frame f - 1, and an overrun frame when its overrun count differs from that of frame f - 1. For frame 0 the counts of frame -1 are taken as zero.

Frame status outputs
--------------------

The frame status outputs change only together with chz_frame_tick, which pulses in the cycle after frame f and its tag have been completely written.

==========================  =====================================================================
Output                      Value after the tick of frame f
==========================  =====================================================================
chz_frame_newest            f (all ones after reset, before the first tick)
chz_frame_any               1 (0 after reset, before the first tick)
chz_swap_cnt                Swap count of frame f
chz_ovr_cnt                 Overrun count of frame f
chz_swap_frame              The newest swap frame up to f
chz_swap_frame_valid        1 while f - chz_swap_frame < HOLD_FRAMES
chz_ovr_frame               The newest overrun frame up to f
chz_ovr_frame_valid         1 while f - chz_ovr_frame < HOLD_FRAMES
==========================  =====================================================================

A valid bit clears at the tick of frame chz_swap_frame + HOLD_FRAMES (or chz_ovr_frame + HOLD_FRAMES). Both valid bits are low after reset.

Sample ring
-----------

The ring holds RING_DEPTH = max(4 x ACQ_N, 2048) frames of N samples in one single-port RAM. Sample (f, k) is at address (f mod RING_DEPTH) x N + k. The tags are in a separate RAM of RING_DEPTH words at address f mod RING_DEPTH.

Frame f is in the ring when chz_frame_any is high and 0 <= chz_frame_newest - f <= RING_DEPTH - 2, with the difference taken modulo 2^32. The frame after the newest is being written over the oldest slot, so the oldest slot is never served. Until frame RING_DEPTH - 2 has been written after reset, a frame is also required to be no older than frame 0 (chz_frame_newest - f <= chz_frame_newest), because the slots ahead of frame 0 hold no data. A read is checked against chz_frame_newest in the cycle in which the ring RAM is accessed.

The ring port is shared by three clients on a fixed round of four cycles. The slot counter runs freely from reset.

======  ============================  =========================================
Slot    Client                        Use
======  ============================  =========================================
0       Frame write                   One sample of the frame being written
1       Acquisition read              One acquisition request, if one is held
2       Chain read                    The held token, if it is a data token
3       Acquisition read              One acquisition request, if one is held
======  ============================  =========================================

A client that presents a request before its slot is always served in that slot, so its latency is bounded and does not depend on the other clients. The frame write needs N of the 130 write slots of a frame.

Acquisition reads
-----------------

plk_acq holds acq_ring_req high with acq_ring_ch and acq_ring_frame stable until chz_acq_ring_gnt pulses in an acquisition slot. Two cycles after the grant, chz_acq_ring_rvalid pulses with the sample in chz_acq_ring_rdata. If the frame was not in the ring at the grant, chz_acq_ring_lost is high with rvalid and the data is zero. You can present the next request in the cycle after a grant, so up to two reads are served per round.

Token path
----------

plk_chz holds one token. chz_tok_ready is high when the holding register is empty or is being emptied in that cycle, which happens in every chain slot. START and CLOSE tokens leave unchanged. For a DATA token, the ring sample of the token's frame and channel is read in the chain slot and placed in the argument at ARG_SMP_LSB, and the rest of the token is unchanged. The token leaves on chz_tok_valid two cycles after its chain slot, so tokens leave in acceptance order and at least four cycles apart.

A DATA token whose frame is not in the ring is not forwarded. chz_lost_valid pulses instead, two cycles after the chain slot, with the token's context id on chz_lost_id and its frame on chz_lost_frame.

Tag reads
---------

plk_ctx may read a tag in any cycle by pulsing ctx_tag_rd_valid with ctx_tag_rd_frame. Exactly TAG_RD_LAT = 2 cycles later, chz_tag_rvalid pulses with the frame's timestamp, swap count and overrun count. A tag is only meaningful for a frame that is in the ring, and the tag of the newest frame can be read from the cycle of its tick on.

Input handshake and frame schedule
----------------------------------

plk_chz accepts a sample from plk_in when in_smp_valid and chz_smp_ready are both high. chz_smp_ready is low in reset and while a complete frame waits for the MAC engine. At the rated input rate that is only the cycle after a frame's last sample. At most one frame can wait, so input that arrives faster than the rated rate is held back in plk_in instead of being lost.

A frame passes through two stages, and each stage works on a different frame at any time. The second stage holds the FFT array until the last sample has been written to the ring. The cycle counts below are from the start of one frame in a stage to the earliest start of the next.

================  ============================================  =============  =============
Stage             Work                                          Cycles, N=32   Cycles, N=16
================  ============================================  =============  =============
MAC               12N complex-by-real MACs                      391            199
FFT, ring write   log2(N) stages of N/2 butterflies, N writes   about 238      about 120
================  ============================================  =============  =============

A frame lasts about 520 cycles at the rated input rate for both sizes (10.24 Msps at N = 32 and 5.12 Msps at N = 16), so both stages finish inside the budget of 480 cycles per frame. At the rated rate a FRAME read returns a frame once its setup phase ends 626 to 629 cycles (N = 32) or 317 to 320 cycles (N = 16) after the edge that accepts the frame's last sample on s_axis. The figure within each range depends on the phase of the ring port's four-cycle round. When input arrives faster than the rated rate, the MAC engine sets the pace at one frame per 391 or 199 cycles.

Ports
-----

The ports are those of plk_chz in the top level. Their handshakes are described above.

=======================  =========  ====  ==========================================================
Port                     Width      Dir   Function
=======================  =========  ====  ==========================================================
in_smp_valid             1          in    Input sample valid
in_smp_data              32         in    Input sample after DC removal
in_smp_time              64         in    Timestamp of a frame's last sample
in_smp_ovr_cnt           8          in    Running count of inserted overrun zeros
chz_smp_ready            1          out   Input sample accepted when high with in_smp_valid
reg_coef_wr_valid        1          in    Coefficient write into the inactive bank
reg_coef_wr_addr         12         in    Tap index i, writes at 12N and above are ignored
reg_coef_wr_data         16         in    Coefficient h[i]
reg_swap_req             1          in    Swap request pulse
chz_swap_pending         1          out   Swap requested and not yet in use
chz_frame_tick           1          out   Frame chz_frame_newest and its tag are written
chz_frame_newest         32         out   Newest complete frame
chz_frame_any            1          out   At least one frame has been written
chz_swap_cnt             8          out   Swap count of the newest frame
chz_swap_frame           32         out   Newest swap frame
chz_swap_frame_valid     1          out   chz_swap_frame is younger than HOLD_FRAMES
chz_ovr_cnt              8          out   Overrun count of the newest frame
chz_ovr_frame            32         out   Newest overrun frame
chz_ovr_frame_valid      1          out   chz_ovr_frame is younger than HOLD_FRAMES
acq_ring_req             1          in    Acquisition read request, held until granted
acq_ring_ch              5          in    Channel of the read
acq_ring_frame           32         in    Frame of the read
chz_acq_ring_gnt         1          out   Request granted in an acquisition slot
chz_acq_ring_rvalid      1          out   Read data valid, two cycles after the grant
chz_acq_ring_rdata       32         out   Ring sample, zero when lost
chz_acq_ring_lost        1          out   The frame was not in the ring at the grant
ctx_tok_valid            1          in    Token valid
ctx_tok                  205        in    Token
chz_tok_ready            1          out   Token accepted when high with ctx_tok_valid
chz_tok_valid            1          out   Token out, with the sample filled in for DATA
chz_tok                  205        out   Token out
chz_lost_valid           1          out   DATA token dropped because its frame was not in the ring
chz_lost_id              6          out   Context id of the dropped token
chz_lost_frame           32         out   Frame of the dropped token
ctx_tag_rd_valid         1          in    Tag read
ctx_tag_rd_frame         32         in    Frame of the tag read
chz_tag_rvalid           1          out   Tag valid, TAG_RD_LAT cycles after the read
chz_tag_ts               64         out   Timestamp of the frame
chz_tag_swap_cnt         8          out   Swap count of the frame
chz_tag_ovr_cnt          8          out   Overrun count of the frame
=======================  =========  ====  ==========================================================

Verification
------------

The unit tests (make test-chz at 32 channels, test-chz16 at 16 channels with ACQ_N = 256, and test-chz_acq1024 with a ring of 2048 frames) drive plk_chz alone from a C++ harness in Verilator, with the bound checker plk_chz_chk active and registers started from random values. Every frame is read back in full through the acquisition port and compared with the reference model's filter bank (plk_chz_push), which the harness also compares with its own implementation of this chapter. Tags, frame status outputs, tokens and lost reports are checked on every occurrence. Expected ring membership is taken from chz_frame_newest, which the harness checks separately to step through 0, 1, 2 and so on.

==========================================  =============================================================
Phase                                       What it covers
==========================================  =============================================================
Power-up reset                              Ports closed in reset
First swap at rated input                   Zero frames before the first swap, swap in mid-frame, overruns
Swaps at frame edges                        Requests with the last and the first sample of a frame
Tones land in their channels                A tone at the centre of channel 5 and of channel N - 6
Full ring port load at rated input          Every acquisition and chain slot used
Full ring port load with backpressure       Every slot used, input faster than rated and held back, swaps
Ring wrap and lost reads                    Reads and tokens just inside and outside both ends of the ring
Swap and overrun frames age out             Valid bits clear at HOLD_FRAMES
Reset under traffic                         Reset with a swap pending, requests in the first cycle after it
==========================================  =============================================================

At the last run every phase passed in all three builds. With a Kaiser-windowed sinc prototype (cutoff 300 kHz, beta 7) loaded, a tone at a channel centre came out of that channel 6.0 dB below its input level, 14.5 dB lower in the two neighbouring channels and at least 69 dB lower in every other channel. With every acquisition and chain slot requested at the rated input rate, the busiest 520-cycle window at N = 32 used 422 ring port cycles (32 writes, 260 acquisition reads and 130 chain reads), with no slot missed. With input faster than the rated rate it used 454, because two frames were written in the window.
