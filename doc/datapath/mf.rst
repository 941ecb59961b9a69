Matched filter
==============

The matched filter (plk_mf) applies a root-raised-cosine filter to the 4-sample-per-symbol output of plk_rot. It holds a 33-sample delay line per context and a tap table for each roll-off. Like every stage of the chain it is stall-free, has a fixed latency and forwards START and CLOSE tokens unchanged.

The arithmetic below is exact. ``a >> k`` is an arithmetic right shift and ``sat16(a)`` limits a to the range -32768 to 32767. Every operation on a complex value applies to I and Q separately.

Tokens
------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Input token
     - Action
   * - START
     - Clears the context's delay line, stores the roll-off bit (CFG_ROLLOFF_BIT of the configuration in the argument) and is forwarded unchanged.
   * - DATA, ARG_PRESENT_BIT set
     - Shifts the sample into the delay line and leaves with the filter output.
   * - DATA, ARG_PRESENT_BIT clear
     - Leaves the delay line as it is and is forwarded unchanged.
   * - CLOSE
     - Forwarded unchanged.

A DATA token that carries a sample leaves with the type, context id, channel and frame of its input token, ARG_PRESENT_BIT set, the filter output in ARG_SMP_LSB and the rest of the argument zero.

Taps
----

The pulse p(t) is the unit-energy root-raised-cosine pulse of the waveform chapter, with t in symbols, and the filter spans plus and minus four symbols at 4 samples per symbol. The 33 taps are

.. math::

   g[d] = \left\lfloor 8192\, p\!\left(\frac{d - 16}{4}\right) + \tfrac12 \right\rfloor, \qquad d = 0 \ldots 32,

as signed 16-bit values. Because 8192 p sampled at quarter symbols sums to about 2^15, the filter has unit gain at DC, and a noise-free burst of amplitude A gives about A at the symbol centres. At roll-off 0.25 the point t = 1 lies on the pulse's removable singularity and takes its limit value.

The filter is symmetric, g[d] = g[32 - d]. The table holds G[j] = g[j] for j = 0 to 16:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - j
     - roll-off 0.25
     - roll-off 0.35
   * - 0
     - 174
     - 17
   * - 1
     - 81
     - 109
   * - 2
     - -150
     - 78
   * - 3
     - -350
     - -78
   * - 4
     - -307
     - -209
   * - 5
     - 49
     - -121
   * - 6
     - 535
     - 210
   * - 7
     - 771
     - 535
   * - 8
     - 435
     - 468
   * - 9
     - -451
     - -181
   * - 10
     - -1395
     - -1107
   * - 11
     - -1628
     - -1545
   * - 12
     - -526
     - -694
   * - 13
     - 1949
     - 1695
   * - 14
     - 5094
     - 4979
   * - 15
     - 7726
     - 7841
   * - 16
     - 8752
     - 8975

The table is generated into rtl/plk_mf_taps.v by the script rtl/plk_mf_taps.py. Roll-off bit 0 selects 0.25 and bit 1 selects 0.35.

Filter
------

Let s[0] be the sample of the current token and s[d] the sample d present tokens earlier in the same context, with zeros for samples before the START token. The output is

.. math::

   \mathrm{acc} = \sum_{j=0}^{15} G[j]\,(s[j] + s[32 - j]) + G[16]\, s[16], \qquad
   y = \mathrm{sat16}\left((\mathrm{acc} + 2^{14}) \gg 15\right).

The pair sums are 17 bits, every product is exact and acc is held in 38 bits, which cannot overflow.

The filter delays the signal by 16 samples. Output sample m of plk_mf is therefore centred where sample m - 16 of plk_rot was, at channel sample F_0 + 2^r (m - 16) - 2^(r+1) + 2 in the notation of the rotator chapter.

Pipeline and state
------------------

A token presented to plk_mf in cycle t leaves on mf_tok_valid in cycle t + 11, whatever its type. The delay line of 33 complex samples (1,056 bits per context) is a one-read one-write RAM row, read in cycle t and written in cycle t + 2. The roll-off bits are flops.

The 17 pair products of I and of Q are spread over four cycles on 10 registered multipliers (five pairs per cycle, the last cycle holding pairs 15 and 16). This relies on the contract's spacing of at least TOKEN_GAP = 4 cycles between tokens.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 15 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - rot_tok_valid
     - in
     - 1
     - Token from plk_rot
   * - rot_tok
     - in
     - TOK_W
     - Token
   * - mf_tok_valid
     - out
     - 1
     - Token to plk_tim
   * - mf_tok
     - out
     - TOK_W
     - Token

Checks
------

The bound checker (dv/checkers/plk_mf_chk.sv) asserts the input spacing of TOKEN_GAP cycles, the fixed latency, an unchanged header and present flag, and unchanged tokens that carry no sample. The filter is tested with plk_rot and plk_tim against the reference model (see the rotator chapter).
