Record output
=============

The record unit (plk_out) collects the LLRs of every context, assembles one record per burst and sends it on the m_axis port. Each context owns a payload region of MAX_PAYLOAD bytes in a single-port RAM of 64-bit words and two header rows. A START token opens the record, DATA tokens from plk_llr add LLRs, and the CLOSE token completes the header and queues the record. When the last word of the record is accepted on m_axis, plk_out returns the context id to plk_ctx.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port group
     - Dir
     - Use
   * - llr_tok_valid, llr_tok
     - in
     - START, DATA and CLOSE tokens from plk_llr, no backpressure
   * - m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tvalid, m_axis_tready
     - out, in
     - Record stream
   * - out_free_valid, out_free_id
     - out
     - Context whose record has left, to plk_ctx
   * - out_rec_evt
     - out
     - One pulse per record sent, to plk_reg

Tokens
------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Token
     - Action
   * - START
     - Writes the start row of the context's header: channel, epoch, t_sync frame, t_sync fraction and peak metric from the token. Clears the context's LLR count.
   * - DATA
     - With ARG_PRESENT_BIT set, appends the LLR in ARG_LLR_LSB (8 bits) to the context's payload. Without it, the token is ignored.
   * - CLOSE
     - Writes the close row of the header: status, timestamp, frequency, rate, SNR and LLR count. Queues the record.

Tokens arrive on llr_tok_valid at up to one per cycle, with no backpressure. plk_out takes every token in the cycle it arrives.

A context holds at most MAX_PAYLOAD LLRs. Further DATA tokens of that context are ignored and the count stays at MAX_PAYLOAD, which the chain never produces for a compliant burst.

Payload store
-------------

LLR k of a record (k from 0) goes to byte k mod 8 of word k / 8 of the context's region, so the first LLR is in bits [7:0] of the first LLR word. The region of context i starts at word i x MAX_PAYLOAD / 8.

The RAM has no byte write mask, so plk_out gathers the first seven LLRs of each word in a register per context and writes the whole word when the eighth LLR arrives. A CLOSE token writes the gathered part of an incomplete last word, with the unused bytes set to zero. Because the payload RAM has one port, LLR writes take priority over record reads. A record read waits for a cycle without a write, which only slows m_axis.

Record format
-------------

A record is four header words followed by ceil(count / 8) LLR words. The header words are:

.. list-table::
   :header-rows: 1
   :widths: 8 10 20 62

   * - Word
     - Bits
     - Field
     - Source
   * - 0
     - 7:0
     - channel
     - START token channel, zero-extended
   * - 0
     - 15:8
     - context
     - Context id, zero-extended
   * - 0
     - 23:16
     - status
     - CLOSE ARG_STATUS_LSB
   * - 0
     - 31:24
     - epoch
     - START ARG_EPOCH_LSB
   * - 0
     - 47:32
     - count
     - Number of LLRs appended since the START token
   * - 0
     - 63:48
     - snr
     - CLOSE ARG_SNR_LSB
   * - 1
     - 63:0
     - timestamp
     - CLOSE ARG_TS_LSB
   * - 2
     - 31:0
     - frequency
     - CLOSE ARG_FEST_LSB
   * - 2
     - 63:32
     - rate
     - CLOSE ARG_REST_LSB
   * - 3
     - 31:0
     - t_sync frame
     - START ARG_TSYNC_LSB
   * - 3
     - 39:32
     - t_sync fraction
     - START ARG_TFRAC_LSB
   * - 3
     - 47:40
     - reserved
     - Zero
   * - 3
     - 63:48
     - metric
     - START ARG_METRIC_LSB

m_axis_tkeep is 8'hFF on every word except the last LLR word, where bit j is set for the bytes that hold an LLR (the low count mod 8 bytes, or all eight when count is a multiple of 8). The unused bytes are zero. m_axis_tlast is high on the last word of the record. A record with no LLRs, such as a burst aborted before its first segment completed, is the four header words alone, with tkeep 8'hFF and tlast on word 3.

Record queue and sending
------------------------

Records are queued in the order in which their CLOSE tokens arrive and sent in that order. The queue holds NUM_CTX ids, so it can never overflow, because each context has at most one record outstanding.

The words of a record pass through a four-entry output buffer, which drives m_axis from registers. Reads are issued only when the buffer has room for them, so the port keeps m_axis_tdata, m_axis_tkeep and m_axis_tlast stable while m_axis_tvalid is high and m_axis_tready is low, and m_axis_tvalid stays high until the word is accepted. Without backpressure and without LLR writes, the port sends one word per cycle, except for one idle cycle between the header and the first LLR word.

In the cycle after the last word of a record is accepted, out_free_valid pulses with the context id and out_rec_evt pulses once. This is the only path by which a context is freed, so the id cannot be reused while any word of its record is still in plk_out. A START token for the same id may arrive in the next cycle.

In reset, m_axis_tvalid is low and the queue and buffer are empty. The payload and header RAMs are not reset, and every field that a record reads was written by its own START, DATA and CLOSE tokens.

Bound checker
-------------

dv/checkers/plk_out_chk.sv is bound to plk_out and asserts the following:

* m_axis_tdata, m_axis_tkeep and m_axis_tlast are stable and m_axis_tvalid stays high while the word waits for m_axis_tready,
* m_axis_tkeep is 8'hFF on every word without tlast,
* each record has exactly one tlast and at least four words, and out_free_valid and out_rec_evt pulse once per record, one cycle after its tlast is accepted,
* an id is freed only after a CLOSE token for it, and at most once per CLOSE,
* no DATA token arrives for a context between its CLOSE and the next START.

Verification
------------

The unit testbench (dv/unit/out) drives plk_out alone with the bound checker active, from random initial register values. It sends START, DATA and CLOSE tokens for random contexts at up to one per cycle, keeps its own copy of each context's LLRs and start and close fields, and builds the expected record words from this chapter when it sends the CLOSE token. Every word on m_axis is compared with the expected record at the head of the queue, together with tkeep and tlast, and out_free_valid and out_rec_evt must pulse exactly once in the cycle after each tlast with the record's id.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Phase
     - Stimulus
   * - Directed records
     - Records of 0, 1, 7, 8, 9 and 17 LLRs, output always ready
   * - Long record
     - MAX_PAYLOAD + 5 LLRs, of which the first MAX_PAYLOAD are kept
   * - Interleaved records
     - All contexts interleaved, tokens on 85 % of cycles, DATA tokens without the present bit, m_axis_tready high half the time
   * - Long stream
     - One context receiving half of all tokens while the others close, ids started again in the cycle after their free
   * - Stalled output
     - m_axis_tready high on 10 % of cycles
   * - Reset
     - Reset while records are queued and on the port, then a new START as soon as reset ends

At the last run both builds passed every check. The build with NUM_CTX = 8 checked 2,871 records and the build with NUM_CTX = 64 checked 3,276. With the output always ready, no record had more than one idle cycle between its words.
