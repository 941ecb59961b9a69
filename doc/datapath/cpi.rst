Carrier phase interpolation
===========================

The carrier interpolator (plk_cpi) holds each context's data symbols until the pilot block after them has been measured. It then interpolates the carrier phase across the segment, rotates every symbol back to the real axis and passes the corrected symbols to plk_llr. The symbol buffer holds MAX_PILOT_SPACING + 16 symbols per context, each stored as its 32-bit sample and its shadow phase rounded to 7 bits. Readout serves every context that has a segment waiting, round-robin, up to one symbol per cycle in all, so plk_cpi is the first stage whose output can carry a token in every cycle.

The arithmetic below is exact. The notation is that of the pilot chapter: ``>>`` is an arithmetic right shift, ``rnd(a, k) = (a + 2^(k-1)) >> k`` and phases are in 2^-16 turn modulo 2^16.

Tokens
------

The input comes from plk_pil with the internal argument fields defined in the pilot chapter (smp, pres, kind, phs, nu, curv, msum, esum).

=================  ============================================================================================
Input              Action
=================  ============================================================================================
START              Empties the context's buffer and descriptor, stores PL, and is forwarded.
DATA, kind 1       Writes the data symbol and its phs into the buffer. Nothing is forwarded.
DATA, kind 2       Closes the segment made of the data symbols written since the previous kind 2 token or START, and queues it for readout. Nothing is forwarded.
DATA, kind 0       Dropped.
CLOSE              Forwarded as soon as the context has no symbol left to read out. Until then it is held.
=================  ============================================================================================

Because plk_pil discards every token after the end frame and a segment is queued only by the token that completes its pilot block, the LLRs of a record are exactly those of the data segments whose closing pilot block completed at or before the end frame. Symbols of an open segment stay in the buffer and are overwritten by the next burst.

Each output DATA token carries one corrected symbol, with the type, context id and channel of the burst and the frame of the token that queued its segment. Its argument holds:

==========  ==========================================================
Bits        Meaning
==========  ==========================================================
17:0        Corrected real part rc, signed
32          ARG_PRESENT_BIT, set
56:33       msum of the segment
85:57       esum of the segment
86          PL is 16
==========  ==========================================================

All other argument bits are zero. START and CLOSE leave unchanged.

Phase interpolation
-------------------

A queued segment k carries, from its kind 2 token, the phase Psi_(k-1) of the pilot block before it (phs), its frequency nu_k and curvature c_k, and its length L_k, counted by plk_cpi. The spacing is Delta_k = L_k + PL. Data symbol j of the segment (j = 0 to L_k - 1) lies x = (PL + 1 + 2j) / 2 symbols after the centre of the block before it, so with x2 = PL + 1 + 2j its carrier phase is

.. math::

   \Psi_j = \Psi_{k-1} + \mathrm{rnd}(\nu_k\, x_2,\ 9) + \mathrm{rnd}\left(c_k\, x_2\, (x_2 - 2\Delta_k),\ 18\right) \pmod{2^{16}}.

This is the straight line through the two block phases in linear mode (c_k = 0). In quadratic mode it is the parabola through blocks k - 2, k - 1 and k, written in Newton form so that it still passes through both neighbouring blocks exactly.

The pilot stage measured the block phases after removing the bends that its updates put into plk_rot's phase. The symbol's own shadow phase phs restores that bend. plk_cpi keeps it to 2^-7 turn, as the 7-bit value

.. math::

   h_j = \mathrm{rnd}(phs_j,\ 9) \bmod 2^7,

where phs_j is taken as an unsigned 16-bit value, and the correction angle is

.. math::

   \gamma_j = \Psi_j - 2^9\, h_j \pmod{2^{16}}.

The rounding adds at most 1/256 turn of phase error to a data symbol. Pilot phases are not affected.

Correction
----------

The symbol is rotated by -gamma_j with a fully pipelined CORDIC in rotation mode. Let a = wrap16(-gamma_j) and take the symbol's I and Q as x and y, held in 19 bits:

1. If a >= 16384, set (x, y) = (-y, x) and a = a - 16384. If a < -16384, set (x, y) = (y, -x) and a = a + 16384.
2. For i = 0 to 15: if a >= 0, set x = x - (y >> i), y = y + (x >> i), a = a - ATAN[i]. Otherwise set x = x + (y >> i), y = y - (x >> i), a = a + ATAN[i]. Both updates use the old x and y.

ATAN is the table of the pilot chapter. The corrected real part rc is the final x, which includes the CORDIC gain G. plk_llr allows for G, because the pilot magnitudes M_k carry the same gain.

Readout
-------

A context requests readout while it has a queued segment with symbols left. In each cycle a round-robin arbiter grants one requesting context, starting after the context granted last, and that context's next symbol is read. Segment symbols leave in order. A START or CLOSE token that is forwarded takes the output slot of its cycle, and readout waits for that cycle.

A grant is withheld in a cycle in which the buffer's write queue asks for its bank (see Symbol buffer). A held CLOSE is not affected, because it does not read the buffer.

A context has at most one queued segment. Readout takes at most 2 x NUM_CTX cycles per symbol, while a context writes at most one symbol every 32 cycles and on average one every 4 x 32 cycles, so the segment is read out long before the next one closes. For the same reason a write never reaches a buffer entry that has not yet been read, because the buffer keeps 16 entries beyond the longest segment. The bound checker asserts both.

A held CLOSE leaves once the context's last symbol has been granted, ahead of any further readout grant, and behind that symbol at the output.

Symbol buffer
-------------

Entry p (0 to MAX_PILOT_SPACING + 15) of context c holds a data symbol as its sample (bits 31:0) and h (bits 38:32). Even entries are kept in bank 0 and odd entries in bank 1, at row c x (MAX_PILOT_SPACING + 16) / 2 + (p >> 1) of the bank. Each bank is one single-port RAM (plk_ram_sp) of NUM_CTX x (MAX_PILOT_SPACING + 16) / 2 words of 39 bits, which is the word width of the fakeram7_2048x39 macro it maps to in synthesis. The 7 bits beside the sample are why the shadow phase is kept to 2^-7 turn. The enable, write enable, address and data of each bank are registered in front of it, and the RAM itself reads in the cycle after. Consecutive symbols of a context alternate between the banks.

A symbol write enters a write queue of four entries in the cycle after its token. In each cycle the oldest queued write goes to its bank unless the readout reads that bank in the same cycle. Readout grants are withheld while the queue holds two writes or more, and in the cycle after a queued write was passed over. A write therefore waits at most three cycles, and the queue never holds more than three writes even with a token in every cycle. Readout of a segment starts at least PL symbol tokens after its last data symbol was written, so it never sees a write still in the queue.

The memories of the default build are:

=====================  ===================================  =========  ==========================
Memory                 Words x bits                         Bits       Macros
=====================  ===================================  =========  ==========================
Symbol buffer          2 banks x 16,896 x 39                1,317,888  18 fakeram7_2048x39
Segment descriptors    64 x 161                             10,304     3 fakeregfile_128x64
Held CLOSE tokens      64 x 205                             13,120     4 fakeregfile_128x64
=====================  ===================================  =========  ==========================

Pipeline and state
------------------

A START token, or a CLOSE token that is not held, presented in cycle t leaves on cpi_tok_valid in cycle t + 27. The grant stage works in cycle t + 1, so a symbol or held CLOSE granted in cycle g leaves in cycle g + 26. The bank address is formed in cycle g + 1 and registered at the bank, the buffer and the descriptor and CLOSE RAMs are read in cycle g + 2, the phase products and the correction angle take five cycles and the rotation CORDIC 17. The descriptor write is registered, so a segment's descriptor is written in the cycle after its closing token.

=======================================================  ===========================================
State per context                                        Storage
=======================================================  ===========================================
Symbol buffer, (MAX_PILOT_SPACING + 16) x 39 bits        two single-port RAM banks
Segment descriptor (frame, channel, length, phase, sums)  one-read one-write RAM row, 161 bits
Held CLOSE token                                         one-read one-write RAM row, TOK_W bits
Write and read pointers, counts, PL, held flag           flops
=======================================================  ===========================================

Checks
------

The bound checker (dv/checkers/plk_cpi_chk.sv) asserts that a segment closes only after the previous one has been read, that a write never overtakes the readout, that no symbol of a context leaves after its CLOSE and that a close and a symbol are never granted together. It also asserts that every symbol is read back as the entry written for it, with the descriptor that its segment was closed with. On the write queue it asserts that it never holds more than four writes and never takes a write while full, that every queued symbol reaches its bank exactly once, in order and with its address and data, that only one bank is written in a cycle and that a write waits fewer than four cycles.

Ports
-----

==============  ===  ===========  ====================================================
Port            Dir  Width        Meaning
==============  ===  ===========  ====================================================
pil_tok_valid   in   1            Token from plk_pil
pil_tok         in   TOK_W        Token
cpi_tok_valid   out  1            Token to plk_llr, at most one per cycle
cpi_tok         out  TOK_W        Token
==============  ===  ===========  ====================================================
