Context manager
===============

The context manager (plk_ctx) turns each confirmation from acquisition into a burst context, schedules the data tokens of all contexts onto the one demodulation chain, and decides where each burst ends. It owns NUM_CTX contexts, numbered 0 to NUM_CTX - 1. A context is allocated on a confirmation, issues one START token, a run of DATA tokens in frame order and one CLOSE token, and is freed when plk_out reports that its record has left on m_axis.

Every rule below is stated in frames, so a model can predict every field that plk_ctx places in a token, except the context id, the cycle of each token and the order of tokens of different contexts.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port group
     - Dir
     - Use
   * - acq_conf_valid, ctx_conf_ready, acq_conf_ch, acq_conf_tsync_frame, acq_conf_tsync_frac, acq_conf_freq, acq_conf_metric, acq_conf_disabled
     - in, out
     - Confirmations from plk_acq, valid and ready
   * - ctx_snap_req, ctx_snap_ch, ctx_snap_frame, reg_snap_cfg, reg_snap_epoch
     - out, in
     - Snapshot lookup in plk_reg, answer one cycle after the request
   * - chz_frame_tick, chz_frame_newest, chz_frame_any, chz_swap_cnt, chz_swap_frame, chz_swap_frame_valid, chz_ovr_cnt, chz_ovr_frame, chz_ovr_frame_valid
     - in
     - Frame status of the sample ring
   * - ctx_tok_valid, ctx_tok, chz_tok_ready
     - out, in
     - Tokens to plk_chz, valid and ready
   * - chz_lost_valid, chz_lost_id, chz_lost_frame
     - in
     - DATA token whose frame had left the ring
   * - ctx_tag_rd_valid, ctx_tag_rd_frame, chz_tag_rvalid, chz_tag_ts, chz_tag_swap_cnt, chz_tag_ovr_cnt
     - out, in
     - Frame tag reads, answer TAG_RD_LAT cycles later
   * - pil_end_valid, pil_end_id, pil_end_frame, pil_end_code
     - in
     - End reports from plk_pil
   * - reg_ch_enable
     - in
     - Effective channel enables
   * - reg_ch_disable
     - in
     - Channels whose effective enable just fell
   * - out_free_valid, out_free_id
     - in
     - Record of the context has left on m_axis
   * - ctx_drop_evt, ctx_ring_trunc_evt, ctx_abort_evt, ctx_active_cnt
     - out
     - Event pulses and the allocated count for plk_reg

Context states
--------------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - Free
     - The id is in the free pool.
   * - Running
     - The START token has been issued. DATA tokens are issued up to the end frame, and the end reason may already be known.
   * - Closed
     - The CLOSE token has been issued. The id waits for out_free_valid.

ctx_active_cnt counts the allocated contexts, from the confirmation that takes an id to the out_free_valid that returns it.

After reset every id is free. Ids are handed out in the order 0, 1, ..., NUM_CTX - 1 until each has been used once, and from then on in the order in which they were freed. You should not rely on this order, because the model does not predict ids.

Allocation
----------

ctx_conf_ready is high when no allocation is in progress. A confirmation is accepted in a cycle where acq_conf_valid and ctx_conf_ready are both high. If no id is free, the burst is dropped, ctx_drop_evt pulses and nothing else happens. An active context is never evicted.

Otherwise plk_ctx takes an id and looks up the channel's configuration snapshot. ctx_snap_req is raised in the cycle after the confirmation is accepted, with ctx_snap_ch set to the confirmation's channel and ctx_snap_frame set to the preamble's first frame

.. math::

   P = t_{sync} - 10 \cdot \mathrm{CHIRP\_N} \pmod{2^{32}},

and the configuration and epoch are taken one cycle later. The symbol rate code r of the snapshot (CFG_RATE) gives the symbol period 4 x 2^r frames and the first data frame

.. math::

   D = t_{sync} - 32 \cdot 2^{r} \pmod{2^{32}},

which is 8 symbol periods before t_sync.

The START token is issued within 12 cycles of the acceptance when the token path is not back-pressured, and ctx_conf_ready stays low until then. Its fields are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - type, id, channel
     - TOK_START, the new context id, the confirmation's channel
   * - frame
     - D
   * - ARG_CFG_LSB (64 bits)
     - Snapshot configuration (CFG layout)
   * - ARG_EPOCH_LSB (8 bits)
     - Snapshot epoch
   * - ARG_TFRAC_LSB (8 bits)
     - t_sync fraction
   * - ARG_FREQ_LSB (32 bits)
     - Acquisition frequency word
   * - ARG_METRIC_LSB (16 bits)
     - Peak metric
   * - ARG_TSYNC_LSB (32 bits)
     - t_sync frame

In the cycle of the snapshot request plk_ctx also notes the newest frame N (chz_frame_newest), the latest swap and overrun frames with their valid bits, and the swap and overrun counts of the newest frame. The flags below use them.

Data tokens
-----------

A running context issues one DATA token for each frame from D upwards, in frame order and without gaps. The token carries TOK_DATA, the id, the channel and the frame, and its argument is zero. A context is eligible for its next frame f when all of these hold:

* its previous token was accepted at least CTX_REVISIT = 32 cycles earlier, and no other token of the context is waiting,
* frame f is in the ring (chz_frame_any is high and 0 <= chz_frame_newest - f <= RING_DEPTH - 2, modulo 2^32),
* no end frame is known yet, or f is at or before the end frame,
* no ring loss has been seen for the context.

plk_ctx works in rounds of TOKEN_GAP = 4 cycles and presents at most one token per round. A START token has priority over a CLOSE token, and a CLOSE token over a DATA token. Among the contexts that want a DATA or CLOSE token, the grant goes round robin, first among groups of eight ids and then among the contexts of the winning group. A context whose next token is a CLOSE keeps its request while the CLOSE token of another context is being built, and once granted it waits in the issue stage until the builder is free. No other context is granted in that time, so a closing context is never passed while it waits for the builder. The eligibility compares and both arbiter levels are registered, so a context's state is sampled up to eight cycles before its token is presented. The order affects the records only through ring truncation under overload and through the order of records on m_axis.

For every DATA token that it presents, plk_ctx reads the tag of the token's frame (ctx_tag_rd_valid, ctx_tag_rd_frame). The swap and overrun counts feed the flags and the tag of t_sync's frame gives the timestamp.

A context whose next frame has left the ring (chz_frame_newest - f > RING_DEPTH - 2, taken as a signed value) is truncated at f. It is checked only while the context waits for no token, 32 cycles or more after its last acceptance, so that a loss reported by plk_chz for the previous token is seen first.

These three compares are taken modulo 2^(RING_AW + 2), on the low RING_AW + 2 bits of each frame index (13 bits at RING_DEPTH = 2048), to keep the 64 comparators small. They agree with the 32-bit compares as long as the first data frame D of a confirmation lies within 2 x RING_DEPTH frames of chz_frame_newest, before or after it, which the acquisition latency bound guarantees. Because a running context is truncated once its next frame leaves the ring, its next frame and end frame stay within that range. Each context keeps only these low bits of its end frame. The CLOSE token carries the full end frame, rebuilt as the next frame plus the signed low-bit difference. Tokens still carry the full 32-bit frame index.

Termination
-----------

Every burst ends at a defined frame, its end frame E.

.. list-table::
   :header-rows: 1
   :widths: 24 22 20 34

   * - Reason
     - Source
     - Status (reason, cause)
     - End frame
   * - Complete
     - pil_end_valid, END_COMPLETE
     - 0, 0
     - pil_end_frame
   * - Sync word not found
     - pil_end_valid, END_TRUNC_SYNC
     - 1, 0
     - pil_end_frame
   * - Loss of lock
     - pil_end_valid, END_TRUNC_LOCK
     - 1, 1
     - pil_end_frame
   * - Ring overrun
     - chz_lost_valid, or the next frame has left the ring
     - 1, 2
     - chz_lost_frame, or that next frame
   * - Aborted
     - reg_ch_disable bit of the context's channel, or a confirmation on a disabled channel
     - 2, 0
     - chz_frame_newest in the cycle in which plk_ctx sees the pulse, or the channel's disable frame

The first reason to reach plk_ctx sets the reason, the cause and E, and later reasons are ignored. When reasons for one context arrive in the same cycle, plk_pil's report is kept over a ring overrun, and a ring overrun over a disable.

A disable aborts every allocated context of the channel that has no end yet, including a context whose START token has not been issued, and a confirmation on that channel accepted in the same cycle as the pulse. A context that is already Closed is not affected.

plk_ctx keeps the disable frame of every channel, the value of chz_frame_newest in the cycle of the channel's latest reg_ch_disable pulse. A confirmation accepted with acq_conf_disabled set, or while the channel's bit of reg_ch_enable is low, starts with the reason aborted and that frame as E. When the pulse arrives in the acceptance cycle, E is chz_frame_newest of that cycle. Acquisition sets acq_conf_disabled on a confirmation that it held when the channel was disabled, and the enable covers a confirmation released in the sweep in which the disable landed. Such a confirmation takes an id like any other and is dropped and counted when no id is free. Its record is the aborted record of a context that was running at the disable. The disable frame is kept in the low RING_AW + 2 bits like every end frame, and a reset sets it to zero. It lies less than ACQ_N frames before the acceptance, so the low-bit compares of the data tokens hold for it too.

A ring loss also stops the context's DATA tokens when another reason came first, so no token is issued at or after a lost frame. Apart from that, a context issues DATA tokens up to E and no further. A report from plk_pil normally arrives after tokens beyond E have been issued, and plk_pil discards those. Once E is known, plk_ctx issues no DATA token after E. When a context has no DATA token left to issue and 32 cycles have passed since its last token, it issues its CLOSE token and becomes Closed. A disable right after a confirmation, and a confirmation that starts aborted, give a START token, the DATA tokens from D to E when D is at or before E, and a CLOSE token.

Close token
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - type, id, channel
     - TOK_CLOSE, the context id, its channel
   * - frame
     - E
   * - ARG_STATUS_LSB (8 bits)
     - Status byte, layout in the interface chapter
   * - ARG_TS_LSB (64 bits)
     - t_sync timestamp, zero when ts_valid is clear
   * - ARG_FEST_LSB, ARG_REST_LSB, ARG_SNR_LSB
     - Zero, filled in by plk_pil and plk_llr

Flags
-----

The crossed flag reports a coefficient swap after the preamble's first frame P and at or before E. plk_ctx sets it when any of these holds:

1. At allocation, the earliest of the last four swap frames that lies after P lies at or before E. plk_ctx keeps the last four values that chz_swap_frame has shown while chz_swap_frame_valid was high, and drops each one once it is HOLD_FRAMES older than the newest frame. A reset of plk_ctx clears them. A swap frame that first appears in the cycle of the snapshot request is not yet among them.
2. The latest swap frame in the cycle in which the CLOSE token is built lies after P and at or before E.
3. A DATA token of frame f at or before E, which plk_chz forwarded, read a tag swap count that differs from the reference count. The reference count is the count of the newest frame at allocation when D lies after that frame, and the tag count of frame D otherwise.

The overrun flag follows the same rules with chz_ovr_frame, chz_ovr_frame_valid and the overrun counts.

Rule 3 finds the first swap after the first data token exactly, because the tokens are consecutive frames. Rules 1 and 2 cover the frames before D and after the last DATA token. The flag is therefore exact unless more than four swaps lie between P and the allocation and the burst ends before the last four of them. The same holds for overruns, where such rates can occur while the input is overloaded.

"After" and "at or before" are the wrap-safe frame compares of the inter-unit contract. A swap or overrun frame whose valid bit has cleared is ignored.

Timestamp
---------

When the DATA token of frame t_sync is presented, its tag read returns the timestamp of t_sync's frame, which plk_ctx keeps. ts_valid is set in the status byte when that token was issued and forwarded by plk_chz and t_sync is at or before E. Otherwise the timestamp field is zero. A burst that ends before t_sync, such as one aborted right after its confirmation, has ts_valid clear.

Freeing and events
------------------

out_free_valid returns an id to the free pool. It is accepted only for a Closed context, and a pulse for any other id is ignored (and flagged by the bound checker). The id can be allocated again in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Pulses
   * - ctx_drop_evt
     - Once per confirmation accepted while no id is free, in the cycle after it
   * - ctx_abort_evt
     - Once per CLOSE token whose reason is aborted, in the cycle after it is accepted
   * - ctx_ring_trunc_evt
     - Once per CLOSE token whose cause is ring overrun, in the cycle after it is accepted

Abort and truncation events are counted when the CLOSE token leaves, because many contexts can end in one cycle.

Bound checker
-------------

dv/checkers/plk_ctx_chk.sv is bound to plk_ctx and asserts the following:

* an id is allocated only while free and freed only while Closed, so every id is freed exactly once per allocation,
* every context issues one START, then DATA tokens in consecutive frame order, then one CLOSE,
* two tokens of one context are accepted at least CTX_REVISIT cycles apart, and any two tokens at least TOKEN_GAP cycles apart,
* no DATA token after E is loaded into the token register once E is known,
* the token output is held stable while ctx_tok_valid is high and chz_tok_ready is low,
* ctx_active_cnt equals the number of allocated contexts.

Verification
------------

The unit testbench (dv/unit/ctx) drives plk_ctx alone with the bound checker active, from random initial register values. It plays plk_acq, plk_reg, plk_chz, plk_pil and plk_out: frames arrive every 64 cycles (256 at 64 contexts) starting just below the 32-bit frame index wrap, tags are answered TAG_RD_LAT cycles after each read, tokens are accepted with random backpressure, end reports follow the DATA token of their frame by 20 to 150 cycles, and records are freed 1 to 40 cycles after their CLOSE token. The expected token stream and every field of every START and CLOSE token follow this chapter, computed from the events that the testbench itself drove.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Phase
     - Stimulus
   * - Single burst
     - One burst on channel 3 that completes
   * - Drops
     - NUM_CTX + 2 confirmations without end reports, then a disable of every channel
   * - Early disables
     - A disable 0 to 11 cycles after the confirmation, with the first data frame ahead of the ring and inside it, and one 40 cycles after it
   * - Ring truncation
     - A confirmation whose first data frame has already left the ring
   * - Racing end reasons
     - A ring loss, an end report and a disable on one context, each pair in the same cycle and up to two cycles apart
   * - Flags
     - A swap inside a preamble, two swaps three frames apart and an overrun inside a burst, and an overrun at the end frame with a swap one frame later, each checked against the exact span between P and E
   * - Immediate reuse
     - NUM_CTX + 24 confirmations with every id freed one cycle after its CLOSE token
   * - Disabled channels
     - A disable, then confirmations with acq_conf_disabled set while the channel is off and after it is on again, with the first data frame before and after the disable frame, a confirmation without the flag while the channel is off, and a flagged confirmation with the disable pulse in its cycle
   * - Random traffic
     - 250 confirmations with backpressure, random disables, swaps, overruns and ring losses
   * - Reset
     - Reset with bursts in flight, then a confirmation as soon as the port opens

At the last run both builds passed every check.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Build
     - Bursts closed
     - Drops
     - Aborts
     - Ring truncations
   * - NUM_CTX = 8, NUM_CH = 16
     - 332
     - 76
     - 105
     - 20
   * - NUM_CTX = 64, NUM_CH = 32
     - 527
     - 217
     - 235
     - 17

The flags were checked on every close except those built within 40 cycles of a swap or overrun, which the testbench cannot place exactly. On 7 and 18 closes respectively they differed from the exact span between P and E. In the cases inspected, either more than four swaps or overruns lay between P and the allocation, the limit stated under Flags, or the burst was confirmed just after the reset of plk_ctx alone, which cleared the kept frames. Each build closed 11 confirmations that started aborted at a kept disable frame. The longest time from a confirmation to the acceptance of its START token was 14 cycles with backpressure, and at most 12 cycles where tokens were always accepted. With 64 contexts eligible, 130 tokens were accepted in one 520-cycle window, the full rate of one per TOKEN_GAP. With 8 contexts the most was 104, which is one token per context every 40 cycles, CTX_REVISIT plus the eligibility and issue pipeline.
