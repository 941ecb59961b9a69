Ingest
======

The ingest unit (plk_in) accepts the input stream, removes its DC offset, queues it for the filter bank and keeps the time base of the last sample of every frame. It never stalls the source. When the queue cannot take a sample, the sample is replaced by a zero so that the filter-bank commutator and the frame count stay aligned with the input.

Data path
---------

A sample is accepted in every cycle in which s_axis_tvalid and s_axis_tready are both high. s_axis_tready falls at once when the block enters reset and rises at the first rising edge of clk after the internal reset releases. It then stays high.

The accepted sample and the value of time_base in that cycle are registered. In the next cycle the DC estimate is subtracted and the result is written into the input FIFO. The filter bank sees the sample on in_smp_data from the cycle after that, so the latency from acceptance to in_smp_valid is two cycles when the FIFO is empty.

==================  =====  ====  ==============================================================
Signal              Width  Dir   Function
==================  =====  ====  ==============================================================
in_smp_valid        1      out   FIFO head holds a sample
in_smp_data         32     out   Sample after DC removal, I in [15:0] and Q in [31:16]
in_smp_time         64     out   Timestamp of the head, defined only when it is a frame's last sample
in_smp_ovr_cnt      8      out   Zeros inserted up to and including this sample, modulo 256
chz_smp_ready       1      in    The filter bank takes the head sample in this cycle
in_ovr_evt          1      out   One-cycle pulse per lost sample
reg_dc_bypass       1      in    CTRL.DC_BYPASS
reg_dc_shift        4      in    CTRL.DC_SHIFT, the shift k below
==================  =====  ====  ==============================================================

The FIFO output follows the usual valid and ready rules. in_smp_valid stays high and the head fields stay stable until the filter bank takes the sample.

Timestamps
----------

Every entry written to the FIFO, sample or inserted zero, takes the next position in the frame count, which starts at zero after reset and runs modulo NUM_CH/2. Only the entry in the last position (NUM_CH/2 - 1) keeps its timestamp. That is the time_base value in the cycle its sample arrived, whether the sample was kept or lost. The one exception is a run of lost samples with more than 16 frame ends (see below). The timestamps sit in a queue of 32 / (NUM_CH/2) entries beside the FIFO, because the FIFO can never hold more frame ends than that.

While the head is in the last position, in_smp_time holds its timestamp and stays stable until the filter bank takes it. For any other head in_smp_time is not defined. plk_chz reads it only with the last sample of a frame, and the two units count positions from the same reset.

DC removal
----------

I and Q are filtered separately by the same first-order loop. Each has a 32-bit signed accumulator A, and k is the value of DC_SHIFT when the sample is processed. For an input component x (16-bit signed) the unit computes:

.. code-block:: text

   e = A >>> k              arithmetic shift, rounds toward minus infinity
   d = x - e                18-bit signed, not saturated
   y = min(max(d, -32768), 32767)
   A = A + d                after y has been produced

The output component is y. A converges to about 2^k times the mean of x, so a constant input is removed exactly once the loop has settled, and the time constant is about 2^k samples (100 us at k = 10 and 10.24 Msps). A stays within plus or minus (2^(15+k) + 2^k), so it never wraps.

=====================  ====================================================
Item                   Value
=====================  ====================================================
Accumulator            32-bit signed per component, reset to 0
DC_SHIFT range         4 to 15, reset value 10 (smaller values are refused)
Rounding of e          Toward minus infinity
Saturation             Output only, to 16-bit signed
Bypass                 y = x, and both accumulators are held at 0
=====================  ====================================================

The accumulators are cleared by reset and held at zero in every cycle in which DC_BYPASS is set. When you clear DC_BYPASS, the estimate restarts from zero with the next sample. A change of DC_SHIFT applies from the next sample processed, and the accumulator is not rescaled, so the estimate will settle again over about 2^k samples. To restart the loop cleanly, you can set DC_BYPASS while you change the shift.

A lost sample (see below) does not pass through the loop and leaves A unchanged.

Input FIFO and overruns
-----------------------

The FIFO has 32 entries. Each entry holds a 32-bit sample and a flag that marks an inserted zero. The last 8 entries are kept for zeros, so a zero can normally be written in the same cycle as the sample it replaces. Occupancy is taken in the cycle after acceptance, when the sample is written, and a pop in that cycle does not count:

* A sample that arrives while fewer than 24 entries are in use is written normally.
* A sample that arrives while 24 or more entries are in use is an overrun. It is lost, and a zero entry with the lost sample's arrival time is written in its place in the same cycle.
* A sample that arrives while all 32 entries are in use, or while zeros are still pending, is also an overrun. It is lost, and its zero is held as pending.

in_ovr_evt pulses once for every overrun, in the cycle after the decision.

Pending zeros are written ahead of anything newer, one per cycle, as soon as an entry is free. While zeros are pending, every arriving sample becomes another pending zero, which keeps the order of the stream. When a sample that becomes pending will take the last position of a frame, its arrival time is placed in a queue of 16 entries and written with its zero, so the frame keeps the arrival time of its own last sample.

A flood can leave more frame ends waiting than the queue holds, so the timestamps of lost samples follow a rule that depends on the input alone. A run is a sequence of consecutive lost samples, and it ends at the next sample that is written normally. The first 16 frame ends of a run keep the arrival time of their own last sample, whether that sample becomes a reserve zero or a pending zero. Every later frame end of the same run takes the arrival time of the run's 16th frame end. Timestamps therefore never decrease. Pending zeros are always written before the next normal sample, so a run never needs more than the 16 queued times, and the queue is empty when a run starts.

Up to 65,535 zeros can be pending. That takes a filter bank stall far longer than the design allows for, and any further loss would shift the frame count.

The zero entry reaches the filter bank as in_smp_data = 0. in_smp_ovr_cnt counts the zeros that have left the FIFO, including the head entry when it is a zero, so the filter bank can tag every frame with the running count. Reset clears the FIFO, the pending count, the queue of pending frame-end times, the frame-end count of the run, and the running count.

At the rated 10.24 Msps a sample arrives every 32.5 cycles, so the 24 normal entries cover a filter-bank stall of about 780 cycles before the first overrun.
