Interface
=========

Polokwane-RX takes complex baseband samples on one AXI4-Stream port, finds and demodulates bursts in NUM_CH channels of 320 kHz, and sends one record per confirmed burst on a second AXI4-Stream port. You configure and observe the block through an APB4 slave and one level interrupt. The block has one clock and one reset.

Build parameters
----------------

=====================  =========  ==============  =================================================
Parameter              Default    Tested values   Meaning
=====================  =========  ==============  =================================================
NUM_CH                 32         16, 32          Channels, and input rate NUM_CH x 320 ksps
NUM_CTX                64         8, 32, 64       Bursts demodulated at once
ACQ_N                  512        256, 512, 1024  Acquisition window and FFT size in channel samples
CHIRP_N                512        512             Chirp length in channel samples
MAX_PILOT_SPACING      512        128, 512        Largest number of data symbols between pilot blocks
MAX_PAYLOAD            2048       2048            Largest number of data symbols in a burst
=====================  =========  ==============  =================================================

The BUILD register reports the parameters of a build.

Ports
-----

===============  =========  ====  ===============================================================
Port             Width      Dir   Function
===============  =========  ====  ===============================================================
clk              1          in    Block clock, 333 MHz
rst_n            1          in    Asynchronous reset, active low
s_axis_tdata     32         in    Input sample, I in [15:0] and Q in [31:16], two's complement
s_axis_tvalid    1          in    Input sample valid
s_axis_tready    1          out   High whenever the block is out of reset
time_base        64         in    Free-running time base, sampled with each accepted input sample
m_axis_tdata     64         out   Record word
m_axis_tkeep     8          out   Byte enables, all ones except on the last word of a record
m_axis_tlast     1          out   Last word of a record
m_axis_tvalid    1          out   Record word valid
m_axis_tready    1          in    Record word accepted
paddr            16         in    APB address, byte address of a 32-bit register
psel             1          in    APB select
penable          1          in    APB access phase
pwrite           1          in    APB write
pwdata           32         in    APB write data
pstrb            4          in    APB write strobes, all ones for every accepted write
pprot            3          in    APB protection, ignored
prdata           32         out   APB read data
pready           1          out   APB ready, high out of reset (no wait states)
pslverr          1          out   APB error, valid with pready in the access phase
irq              1          out   Level interrupt, registered
===============  =========  ====  ===============================================================

Clock and reset
---------------

Everything runs on clk. Asserting rst_n resets the whole block at once. The release of rst_n is synchronized by two flip-flops, so the logic leaves reset at the second rising edge of clk after rst_n rises. While the logic is in reset, s_axis_tready, m_axis_tvalid, pready and irq are low, so that no port accepts or offers a transfer. s_axis_tready and pready rise at the next rising edge, the third after rst_n rises. An APB access or an input sample presented in the first cycles after rst_n rises simply waits for pready or s_axis_tready, as the protocols allow.

A reset clears every control register, pointer, counter, valid bit and pending request. RAM contents are not reset, and the block never uses a RAM word before writing it. After reset the block is in this state:

* The block and every channel are disabled, so no burst is acquired.
* Both coefficient banks are unloaded. The filter bank writes zero frames until the first coefficient swap.
* The shadow and committed channel settings hold their reset values, with epoch 0 and no commit frame.
* The frame index restarts at 0 with the first frame after reset, and every context is free.

A reset in the middle of a burst discards it without a record. A record that was partly sent on m_axis is cut, and the receiver must drop a record whose tlast it did not see before the reset.

To start the block, load the coefficients into the inactive bank and request a swap, write and commit the channel settings, set the thresholds, and then set CTRL.ENABLE and the channel enables. The coefficients must give a prototype response of -6 dB at 320 kHz from the channel centre, as a Kaiser-windowed sinc of 12 x NUM_CH taps with cutoff 320 kHz and beta 5.65 does, because the ownership, duplicate and image rules of acquisition depend on how much of a neighbour's burst the filter passes.

Input stream
------------

Input samples arrive at up to NUM_CH x 320 ksps (10.24 Msps at 32 channels), which is one sample per 32.5 cycles on average. The stream is valid-qualified and may pause. NUM_CH / 2 accepted samples make one filter-bank frame, so a pause delays frames but never shifts the commutator. The timestamp of a frame is the time_base value in the cycle its last sample was accepted, also when that sample is lost in an overrun. Only an overload that leaves more than 16 frame ends waiting as pending zeros gives later frames a later arrival time, as described in the ingest chapter.

s_axis_tready is high whenever the block is out of reset, so the block never back-pressures the source. If the internal input FIFO has no room when a sample arrives (the level is given in the ingest chapter), the sample is lost (an overrun). It is counted in CNT_OVERRUN, sets IRQ_STATUS.OVERRUN, and a zero sample takes its place as soon as there is room. Each record whose burst spans a frame holding such a zero carries the overrun flag. DC removal is applied to every input sample and is described in the ingest chapter.

Records
-------

Each confirmed burst produces exactly one record, unless it was dropped because every context was busy (counted in CNT_DROP). A record is four header words followed by the LLR words. Records leave in the order in which their bursts end, which depends on load, so you should match records by channel and t_sync rather than by position.

The LLRs are packed eight per word, the first LLR in bits [7:0] of the first LLR word. The last word carries ceil(count / 8) x 8 - count unused bytes, which are zero and have their m_axis_tkeep bits low. Every other word has m_axis_tkeep = 8'hFF. A record with no LLRs is the four header words alone. m_axis_tlast is high on the last word. The block holds m_axis_tdata, m_axis_tkeep and m_axis_tlast stable while m_axis_tvalid is high and m_axis_tready is low, and it never drops m_axis_tvalid before the word is accepted.

========  =======  ====================  ===================================================================
Word      Bits     Field                 Meaning
========  =======  ====================  ===================================================================
0         7:0      channel               Channel that owns the burst
0         15:8     context               Context that demodulated it, 0 to NUM_CTX - 1
0         23:16    status                End reason, cause and flags, see below
0         31:24    epoch                 Epoch of the configuration snapshot used for the burst
0         47:32    count                 Number of LLRs (data symbols) in the record
0         63:48    snr                   SNR estimate, format in the LLR chapter
1         63:0     timestamp             time_base of t_sync's frame, zero when the timestamp-valid flag is clear
2         31:0     frequency             Final carrier offset estimate, signed, 640 kHz / 2^32 per LSB
2         63:32    rate                  Final Doppler rate estimate, signed, units in the carrier recovery chapter
3         31:0     t_sync frame          Frame index of t_sync
3         39:32    t_sync fraction       Fraction of a channel sample, 1/256 per LSB (the timing offset)
3         47:40    reserved              Zero
3         63:48    metric                Acquisition peak metric, format in the acquisition chapter
========  =======  ====================  ===================================================================

Status byte:

======  ============  ==================================================================================
Bits    Field         Values
======  ============  ==================================================================================
1:0     reason        0 complete, 1 truncated, 2 aborted
3:2     cause         With reason truncated: 0 sync word not found, 1 loss of lock, 2 ring overrun. Otherwise 0
4       crossed       A coefficient swap took effect after the preamble's first frame and at or before the end frame
5       overrun       An input overrun zero lies in a frame after the preamble's first frame and at or before the end frame
6       ts_valid      The timestamp field holds the timestamp of t_sync's frame
7       reserved      Zero
======  ============  ==================================================================================

Every burst ends at a defined frame, its end frame:

==================================  ====================================================================
Reason                              End frame
==================================  ====================================================================
Complete                            The frame whose token completed the closing pilot block of the last segment
Truncated, sync word not found      The frame of the token that decided it
Truncated, loss of lock             The frame of the token that decided it
Truncated, ring overrun             The frame that had left the sample ring when the burst needed it
Aborted                             The newest frame in the ring when the disable reached the context manager, which is the FRAME value that a read returns when its setup phase directly follows the access phase of the disabling write (a CH_ENABLE write or a CTRL write that clears ENABLE)
==================================  ====================================================================

The first reason to occur is kept. A record holds the LLRs of exactly the data segments whose closing pilot block completed at or before the end frame, in symbol order. An open segment is discarded, so an aborted or truncated record holds a whole number of segments. A burst disabled before its first data token gives an aborted record with zero LLRs and a complete header.

A context is freed only when the last word of its record has been accepted on m_axis. While the output is stalled, contexts stay busy, and new bursts are dropped once all NUM_CTX are busy.

Registers
---------

.. include:: registers.rst

Requests that meet
------------------

Where two requests meet on one resource in one cycle, the outcome is as follows.

=========================================================  ============================================================================
Requests                                                   Outcome
=========================================================  ============================================================================
Commit and a confirmation on the same channel              The snapshot is chosen by the preamble's first frame, not by the cycle. The commit is stamped with the frame being written, which lies after that preamble's first frame, so the burst takes the previous settings.
Commit and a snapshot lookup in the same cycle             The lookup sees the banks as they were before the commit. By the rule above the result is the same either way.
Two commits to one channel                                 The second is refused with PSLVERR while the first is held (COMMIT_READY low).
Coefficient write and a pending swap                       The write is refused with PSLVERR and changes nothing.
Swap request and a pending swap                            The request is refused with PSLVERR.
Channel disable and a confirmation on that channel         A confirmation accepted before the disable reaches the context manager is aborted with the others. A confirmation that acquisition holds at the disable is passed on after the next sweep and aborted at the disable frame, or dropped and counted when no context is free. Unconfirmed candidates of the channel are cleared.
Channel disable and an end report from carrier recovery    The first to reach the context manager sets the end reason and end frame.
Ring overrun and another end reason                        The first to reach the context manager wins.
IRQ_STATUS write-one-to-clear and a new event on that bit  The event wins and the bit stays set.
Counter event and a read of that counter                   The read returns the value before the event.
LLR write and record read on the payload store             The LLR write has priority. The record read waits, which only slows m_axis.
=========================================================  ============================================================================

Interrupt
---------

irq is a registered level, the OR of IRQ_STATUS AND IRQ_ENABLE. It rises one cycle after the event that sets the status bit and falls one cycle after the write that clears the last enabled bit. The events are listed with IRQ_STATUS in the register chapter.
