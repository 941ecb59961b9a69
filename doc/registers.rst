The register file (plk_reg) is an APB4 slave of 32-bit registers on the block clock. It holds the global controls, the per-channel settings with their shadow and committed banks, the coefficient window, the event counters and the interrupt. Addresses are byte addresses and every register is 32 bits wide.

Bus behaviour
~~~~~~~~~~~~~

pready is low while the block is in reset and rises at the first rising edge of clk after the internal reset releases. From then on it stays high, so every transfer takes exactly two cycles, a setup phase and an access phase. pprot is ignored.

The block decodes a transfer at the rising edge that ends its setup phase. prdata and pslverr are taken from the register state at that edge and are held through the access phase. A write that is accepted takes effect at the rising edge that ends the access phase. A write that is refused is answered with pslverr high and changes nothing. pslverr is high only in the access phase of a refused transfer. A transfer whose setup phase fell inside reset is decoded in the first cycle after reset and completes one cycle later.

Reads never fail except at an unmapped or unaligned address. A per-channel block for a channel at or above NUM_CH and a coefficient index at or above 12 x NUM_CH are unmapped. A read of a write-only location (COMMIT and the coefficient window) returns zero without error. Bits that a register does not define are ignored on write and read as zero, except in SHADOW_CFG, where they must be zero.

A transfer is refused with pslverr in these cases:

=========================================================  ===============
Case                                                       Access
=========================================================  ===============
paddr[1:0] is not zero                                     Read and write
Unmapped address                                           Read and write
pstrb is not 4'b1111                                       Write
Write to a read-only register                              Write
CTRL.DC_SHIFT below 4                                      Write
SHADOW_CFG value out of range (see below)                  Write
COMMIT names a channel whose COMMIT_READY bit is low       Write
Coefficient write while a swap is pending                  Write
SWAP request while a swap is pending                       Write
=========================================================  ===============

Register map
~~~~~~~~~~~~

==================  ==================  ======  ===============  ==============================================
Offset              Name                Access  Reset            Function
==================  ==================  ======  ===============  ==============================================
0x0000              ID                  RO      0x504C4B52       Block identifier
0x0004              BUILD               RO      build            Build parameters
0x0008              CTRL                RW      0x000000A0       Block enable and DC removal
0x000C              STATUS              RO      0x00000000       Interrupt and swap state
0x0010              IRQ_STATUS          W1C     0x00000000       Latched events
0x0014              IRQ_ENABLE          RW      0x00000000       Interrupt enables
0x0018              FRAME               RO      0xFFFFFFFF       Newest frame in the sample ring
0x001C              SWAP                RW      0x00000000       Coefficient swap request and count
0x0020              CH_ENABLE           RW      0x00000000       Channel enables
0x0024              COMMIT              WO      0x00000000       Commit the shadow bank of a channel set
0x0028              COMMIT_READY        RO      all channels     Channels that can take a commit
0x002C              ACTIVE              RO      0x00000000       Allocated contexts
0x0030              ACQ_PRE_THRESH      RW      0x00000000       Acquisition pre-threshold
0x0034              ACQ_DET_THRESH      RW      0x00000000       Acquisition detection threshold
0x0038              ACQ_CONF_THRESH     RW      0x00000000       Acquisition confirmation threshold
0x0040              CNT_CONFIRM         RO      0x00000000       Confirmations accepted
0x0044              CNT_DROP            RO      0x00000000       Bursts dropped with every context busy
0x0048              CNT_DUPLICATE       RO      0x00000000       Duplicate confirmations suppressed
0x004C              CNT_RING_TRUNC      RO      0x00000000       Bursts truncated by a ring overrun
0x0050              CNT_RECORD          RO      0x00000000       Records sent
0x0054              CNT_OVERRUN         RO      0x00000000       Input samples lost
0x0058              CNT_COMMIT          RO      0x00000000       Commits accepted
0x005C              CNT_ABORT           RO      0x00000000       Bursts aborted by a disable
0x0400 + 0x20 x c   channel c block     mixed   see below        Settings of channel c, c < NUM_CH
0x1000 + 4 x i      COEF[i]             WO      none             Coefficient i of the inactive bank
==================  ==================  ======  ===============  ==============================================

Every other address is unmapped. The threshold reset values are those of the acquisition chapter. COMMIT_READY resets with a one for every channel below NUM_CH.

Global registers
~~~~~~~~~~~~~~~~

BUILD reports the parameters of the build.

=====  ===============================  ==============================
Bits   Field                            Value
=====  ===============================  ==============================
7:0    NUM_CH                           16 or 32
15:8   NUM_CTX                          8, 32 or 64
19:16  log2 ACQ_N                       8, 9 or 10
23:20  log2 MAX_PILOT_SPACING           7 or 9
27:24  log2 MAX_PAYLOAD                 11
=====  ===============================  ==============================

CTRL holds the global controls. A write with DC_SHIFT below 4 is refused.

=====  =========  ======  =====  ==================================================================
Bits   Field      Access  Reset  Meaning
=====  =========  ======  =====  ==================================================================
0      ENABLE     RW      0      Block enable. Every channel is effectively disabled while it is 0
1      DC_BYPASS  RW      0      Pass input samples without DC removal
7:4    DC_SHIFT   RW      10     DC loop shift k, 4 to 15 (ingest chapter)
=====  =========  ======  =====  ==================================================================

STATUS shows state that software may poll.

=====  ============  ==================================================================
Bits   Field         Meaning
=====  ============  ==================================================================
0      IRQ           Level of the irq output
1      SWAP_PENDING  A coefficient swap has been requested and has not yet taken effect
=====  ============  ==================================================================

FRAME is the index of the newest frame written to the sample ring. It reads 0xFFFFFFFF until the first frame after reset has been written. ACTIVE holds the number of allocated contexts, 0 to NUM_CTX.

ACQ_PRE_THRESH, ACQ_DET_THRESH and ACQ_CONF_THRESH each hold a 16-bit threshold in bits [15:0]. Their meaning is given in the acquisition chapter.

Channel enables
~~~~~~~~~~~~~~~

CH_ENABLE bit c enables channel c. Bits at and above NUM_CH are ignored. A channel is effectively enabled when its CH_ENABLE bit and CTRL.ENABLE are both set, and only an effectively enabled channel acquires bursts. A change acts at once, at the edge that ends the access phase. When the effective enable of a channel falls, whether by a CH_ENABLE write or by clearing CTRL.ENABLE, every active burst of that channel is closed with an aborted record and the channel's pending acquisitions are discarded. Setting a bit that is already set, or changing CH_ENABLE while CTRL.ENABLE is clear, has no such effect.

Channel settings and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel has three banks of settings. You write the shadow bank. A commit copies it to the current bank, and the bank it replaces becomes the previous bank. Each burst runs to its end on one bank, chosen when the burst is allocated by the first frame of its preamble, so a commit takes effect at the channel's next preamble.

The block for channel c starts at 0x0400 + 0x20 x c.

======  ===========  ======  ============  ==============================================
Offset  Name         Access  Reset         Function
======  ===========  ======  ============  ==============================================
0x00    SHADOW_CFG   RW      0x1000800C    Burst format to be committed
0x04    SHADOW_SYNC  RW      0x1ACFFC1D    Sync word to be committed
0x08    CUR_CFG      RO      0x1000800C    Burst format of the current bank
0x0C    CUR_SYNC     RO      0x1ACFFC1D    Sync word of the current bank
0x10    CUR_STATE    RO      see below     Epochs and commit state
0x14    CUR_FRAME    RO      0x00000000    Commit frame of the current bank
0x18    PREV_CFG     RO      0x1000800C    Burst format of the previous bank
0x1C    PREV_SYNC    RO      0x1ACFFC1D    Sync word of the previous bank
======  ===========  ======  ============  ==============================================

SHADOW_CFG and the two committed copies have this layout. A SHADOW_CFG write with a field out of range or a reserved bit set is refused.

=======  ============  ======  ===================================================
Bits     Field         Reset   Meaning and legal range
=======  ============  ======  ===================================================
1:0      RATE          0       Symbol rate: 0 is 160, 1 is 80, 2 is 40 and 3 is 20 ksym/s
2        ROLLOFF       1       Roll-off: 0 is 0.25, 1 is 0.35
3        PILOT_LEN     1       Pilot block length: 0 is 8, 1 is 16 symbols
4        INTERP        0       Carrier phase interpolation: 0 linear, 1 quadratic
7:5      reserved      0       Must be zero
17:8     PS            128     Data symbols between pilot blocks, 32 to MAX_PILOT_SPACING
19:18    reserved      0       Must be zero
31:20    PAYLOAD       256     Data symbols in the burst, 1 to MAX_PAYLOAD
=======  ============  ======  ===================================================

PS resets to 128 so that the reset value is legal in every build. The sync word resets to 0x1ACFFC1D. Its bit 31 is sent first, as described in the waveform chapter.

CUR_STATE shows the commit state.

=====  ===========  =====  ==================================================================
Bits   Field        Reset  Meaning
=====  ===========  =====  ==================================================================
7:0    EPOCH        0      Epoch of the current bank
8      HELD         0      The commit frame is valid, so the channel cannot take a commit
9      ENABLED      0      The channel is effectively enabled
23:16  PREV_EPOCH   0      Epoch of the previous bank
=====  ===========  =====  ==================================================================

A write to COMMIT names a set of channels in bits [NUM_CH-1:0]. Bits above are ignored. If any named channel is held (its COMMIT_READY bit is low) the whole write is refused and nothing changes. Otherwise, at the edge that ends the access phase, every named channel does the following in one step:

1. The current bank, with its epoch, becomes the previous bank.
2. The shadow bank becomes the current bank.
3. The current epoch becomes the old current epoch plus one, modulo 256.
4. The commit frame becomes FRAME + 1, the frame being written, and HELD is set.

A commit with an empty set is accepted, changes nothing and is not counted. An accepted commit with a non-empty set increments CNT_COMMIT by one. Writing a shadow register never changes a committed bank, and the shadow bank keeps its value after a commit.

HELD clears in the cycle after FRAME - CUR_FRAME reaches HOLD_FRAMES = 11 x CHIRP_N + 2 x ACQ_N frames (6656 at the default build). Until then the channel's COMMIT_READY bit is low and a further commit to it is refused. Because FRAME steps by one, the hold ends in the cycle after FRAME equals CUR_FRAME + HOLD_FRAMES modulo 2^32. The hold covers the preamble plus the longest confirmation latency, so every burst whose preamble began before the commit frame has been allocated before the previous bank can be replaced. At reset every channel has epoch 0 and previous epoch 0, both banks hold the reset values, and HELD is clear.

When a burst is allocated, the context manager looks up its channel with the first frame of its preamble, p. The lookup returns the current bank and its epoch when HELD is clear or when p - CUR_FRAME, taken as a signed 32-bit difference, is zero or positive. Otherwise it returns the previous bank with its own epoch. The lookup sees the banks as they were before any commit that lands in the same cycle. The epoch in a record is the epoch returned by this lookup.

Coefficients and swaps
~~~~~~~~~~~~~~~~~~~~~~

The filter bank has two coefficient banks. You write the inactive bank through the coefficient window and then request a swap, which takes effect at a frame boundary. The swap frame is the first frame whose last sample is accepted on s_axis at or after the edge that ends the SWAP write's access phase. Samples that wait in the input FIFO, as after input faster than the rated rate, can make an earlier frame the swap frame. A write to COEF[i] at 0x1000 + 4 x i, for i below 12 x NUM_CH, stores pwdata[15:0] as coefficient i of the inactive bank. The order of coefficients is given in the channelizer chapter. The window is write-only and reads as zero. The inactive bank keeps what you wrote, so a bank must be loaded in full before a swap.

SWAP has these fields.

=====  ============  ======  ==================================================================
Bits   Field         Access  Meaning
=====  ============  ======  ==================================================================
0      REQUEST       W       Write 1 to request a swap. Writing 0 does nothing
0      PENDING       R       A swap has been requested and has not yet taken effect
15:8   COUNT         R       Number of swaps that have taken effect since reset, modulo 256
=====  ============  ======  ==================================================================

While PENDING is set, a swap request and every coefficient write are refused. PENDING is set from the cycle after an accepted request until the first frame computed from the new bank has been written to the sample ring. COUNT moves in the same cycle in which PENDING clears, and SWAP_DONE is raised in IRQ_STATUS when it clears.

Counters
~~~~~~~~

The eight counters are 32-bit, read-only, reset to zero and wrap at 2^32. Each counts one event per cycle in which the event occurs.

===============  ==================================================================================
Counter          Event
===============  ==================================================================================
CNT_CONFIRM      A confirmation is accepted by the context manager
CNT_DROP         A confirmed burst is dropped because every context is busy
CNT_DUPLICATE    A duplicate confirmation from a neighbouring channel is suppressed
CNT_RING_TRUNC   A burst is truncated because its next frame had left the sample ring
CNT_RECORD       A record's context is freed, one cycle after its last word is accepted on m_axis
CNT_OVERRUN      An input sample is lost and replaced by a zero
CNT_COMMIT       A COMMIT write with a non-empty channel set is accepted
CNT_ABORT        A burst is closed as aborted by a disable
===============  ==================================================================================

Interrupt
~~~~~~~~~

IRQ_STATUS latches one bit per event class, on the events of the counter table. A bit is set in the cycle after its event and stays set until you write a one to it. RECORD is therefore set two cycles after the last word of a record is accepted on m_axis. Writing zero leaves a bit unchanged. IRQ_ENABLE has the same layout and resets to zero.

=====  ============  ==============================================================
Bit    Field         Set by
=====  ============  ==============================================================
0      RECORD        A record was sent
1      DROP          A burst was dropped
2      OVERRUN       An input sample was lost
3      RING_TRUNC    A burst was truncated by a ring overrun
4      SWAP_DONE     SWAP.PENDING cleared
5      DUPLICATE     A duplicate confirmation was suppressed
6      CONFIRM       A confirmation was accepted
7      ABORT         A burst was aborted
=====  ============  ==============================================================

irq is driven from a flip-flop that holds the OR of the bits of IRQ_STATUS AND IRQ_ENABLE, so it changes in the same cycle as the register bits that cause it. It is low in reset.

Accesses that meet internal events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===============================================  ==========================================================================
Access and event in one cycle                    Outcome
===============================================  ==========================================================================
IRQ_STATUS write of one and an event of the bit  The event wins and the bit stays set
IRQ_ENABLE write and an event                    The status bit is set, and irq follows the new enable
Read and an event on the register read           The read returns the value at the edge that ends the setup phase, before any event at that edge
COMMIT and a new frame                           The commit frame is FRAME + 1 as seen in the access phase, before the new frame is counted
COMMIT and HELD clearing                         The commit is decided at the setup phase, so a channel that was held then is refused
COMMIT and a snapshot lookup                     The lookup sees the banks before the commit
COEF or SWAP write and the swap taking effect    The write is decided at the setup phase and is refused if PENDING was set then, even if it clears before the access phase ends
Disable and a confirmation on the channel        The burst is aborted with the others, as described in the interface chapter
===============================================  ==========================================================================
