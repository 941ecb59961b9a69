Preamble acquisition
====================

The acquisition unit (plk_acq) finds chirp preambles in every channel and hands each one to the context manager (plk_ctx) as a confirmation with channel, t_sync, carrier offset and a peak metric. At regular grid points it reads a window of ACQ_N channel samples of every channel from the sample ring, dechirps the window with an up and a down reference, and passes both products through one shared ACQ_N-point FFT. Each channel keeps a small table of candidates that accumulate the up-chirp power of a burst, detect it, find the start of the down-chirps and confirm the burst on the down-chirp windows. Confirmations are held until every neighbouring channel has had the chance to confirm the same burst, so that a burst seen by two channels is released once.

The arithmetic below is exact. A model that follows it reproduces every confirmation and every duplicate event from the channel samples, the thresholds and the channel enables.

Notation
--------

In this chapter N = CHIRP_N = 512, M = ACQ_N (256, 512 or 1024), H = M / 2 and L = 2N / M, the number of grid steps in one chirp (4, 2 or 1). ``a >> k`` is an arithmetic right shift, which rounds toward minus infinity. Frame numbers are 32 bits and wrap, and "a is after b" means that a - b, taken as a signed 32-bit value, is positive. Frequency words are those of the inter-unit contract (2^32 is 640 kHz), and a frequency word of bin k of an M-point FFT is k x 2^32 / M.

Window grid and sweeps
----------------------

The grid points are the frames g = M - 1 + jH for j = 0, 1, 2 and so on. The window of grid point g holds frames g - M + 1 to g, so successive windows overlap by half. A sweep for grid point g starts once frame g has been written to the ring (chz_frame_tick with chz_frame_newest equal to g) and processes channels 0 to NUM_CH - 1 in that order. Each window is read once from the ring into one half of a double-buffered window buffer, and the FFT works on one half while the next channel's window is read into the other. A sweep takes about 2.3 x M cycles per channel (36,867 cycles, or 71 frames, for 32 channels at M = 512 in the unit test), well inside the H frames between grid points. If a sweep is still running at the next grid point, that sweep starts as soon as the running one has released its confirmations, and no grid point is skipped.

A sample that the ring reports as lost is taken as zero.

Chirp reference
---------------

The reference is the up-chirp of the waveform chapter, sampled at the channel rate and repeated with period N. Its phase at index v (0 to N - 1) is (v^2 - N v) / (4N) turns, and the table holds

.. math::

   r_I[v] = \left\lfloor 32767 \cos\left(2\pi \frac{(v^2 - N v) \bmod 4N}{4N}\right) + \tfrac12 \right\rfloor, \qquad
   r_Q[v] = \left\lfloor 32767 \sin\left(2\pi \frac{(v^2 - N v) \bmod 4N}{4N}\right) + \tfrac12 \right\rfloor

as signed 16-bit values. The sample of frame f is always dechirped with entry v = f mod N. A window therefore uses the slice of the periodic reference that matches its own frames: half a period at M = 256, one period (starting at any index) at M = 512 and two periods at M = 1024. The table is generated into rtl/plk_acq_chirp_rom.v by the script rtl/plk_acq_tables.py.

Dechirp
-------

For a ring sample x and the reference entry r of its frame, the up product multiplies by conj(r) and the down product by r:

.. math::

   u_I = (x_I r_I + x_Q r_Q + 2^{14}) \gg 15, \qquad u_Q = (x_Q r_I - x_I r_Q + 2^{14}) \gg 15,

.. math::

   d_I = (x_I r_I - x_Q r_Q + 2^{14}) \gg 15, \qquad d_Q = (x_Q r_I + x_I r_Q + 2^{14}) \gg 15.

The results are 18-bit signed values and never overflow. Sample n of the FFT input is the product for frame g - M + 1 + n.

A burst whose preamble starts at frame s (with s0 = s mod N, possibly fractional) dechirps, in an up-chirp window, into two tones. Tone A, at frequency fo - s0 / (2N) cycles per sample, comes from the frames with v >= s0, and tone B, half a turn higher, from the frames with v < s0. In a down-chirp window tone A lies at fo + s0 / (2N) and tone B again half a turn away. At M = 512 and 1024 every window covers each v equally often, so tone B holds the fraction s0 / N of the samples of every window that lies inside the chirps.

FFT
---

The FFT is a radix-2^2 decimation-in-frequency transform of M points on 18-bit complex values. Every butterfly halves its result, so the output is the DFT divided by M. The computation is given here in array form. The hardware is a single-path delay-feedback pipeline that takes one sample per cycle and produces the same values.

Start with a[n], n = 0 to M - 1, equal to the dechirped window. For each stage pair p = 0, 1, ... while 4^(p+1) <= M, let B = M / 4^p and work on every block of B consecutive elements. Within a block write the offset as n = n1 B/2 + n2 B/4 + n3 with n1, n2 in {0, 1} and 0 <= n3 < B/4.

1. First butterfly. For each n2 and n3, with a = element (0, n2, n3) and b = element (1, n2, n3), set element (0, n2, n3) to bf(a + b) and element (1, n2, n3) to bf(a - b).
2. Second butterfly. For each n1 and n3, with a = element (n1, 0, n3) and b = element (n1, 1, n3), first replace b by -j b if n1 = 1 (that is, b_I, b_Q becomes b_Q, -b_I). Then set element (n1, 0, n3) to bf(a + b) and element (n1, 1, n3) to bf(a - b).
3. Twiddle. Multiply element (n1, n2, n3) by W_B^e with e = n3 (n1 + 2 n2), unless e = 0.

Here bf(s) = (s + 1) >> 1 on I and Q separately. If log2 M is odd (M = 512), a last radix-2 stage on blocks of two elements sets a[2i] to bf(a[2i] + a[2i+1]) and a[2i+1] to bf(a[2i] - a[2i+1]).

The twiddle W_B^e is the entry e x 1024 / B of the table

.. math::

   w_I[i] = \left\lfloor 32767 \cos(2\pi i / 1024) + \tfrac12 \right\rfloor, \qquad
   w_Q[i] = -\left\lfloor 32767 \sin(2\pi i / 1024) + \tfrac12 \right\rfloor,

and the product of x and w is

.. math::

   y_I = (x_I w_I - x_Q w_Q + 2^{14}) \gg 15, \qquad y_Q = (x_I w_Q + x_Q w_I + 2^{14}) \gg 15.

The table is generated into rtl/plk_acq_twiddle_rom.v by the same script. At the end, element n holds bin X[k] with k the bit reversal of n in log2 M bits.

Power, noise and cells
----------------------

The power of bin k is P[k] = X_I[k]^2 + X_Q[k]^2, an unsigned 36-bit value. Because a chirp sweeps half the channel rate, the energy of a burst is split between bins k and k + H, so the detector works on H folded bins. Folded bin k (0 <= k < H) covers the four bins

.. math::

   b_0 = k, \quad b_1 = k + 1, \quad b_2 = k + H, \quad b_3 = (k + H + 1) \bmod M,

a lower pair b0, b1 and an upper pair b2, b3 of neighbouring bins, so that a tone between two bins is kept whole. Its cell is C[k] = P[b0] + P[b1] + P[b2] + P[b3]. The noise estimate of a window is the mean bin power of its up spectrum, mu = (sum of P[k] over all M bins) >> log2 M. The down spectrum has the same total power, so one estimate serves both. The up peak of the window is the folded bin kp with the largest up cell Cu[kp], and the down peak is kq with the largest down cell Cd[kq], the lower index winning a tie. The down scan also keeps a group peak for each of 16 groups of H/16 consecutive folded bins (group j holds bins j H/16 to (j + 1) H/16 - 1). It is the bin of the group with the largest down cell, the lower index winning a tie.

Thresholds
----------

The three thresholds are unsigned 16-bit values in units of 1/16 of the noise estimate. A test of a cell sum S against threshold T with noise sum Z passes when 16 S >= T Z, computed exactly.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 45

   * - Register
     - Reset
     - Value
     - Test
   * - ACQ_PRE_THRESH
     - 0x0100
     - 16.0
     - Opens a candidate on one window's up peak, and qualifies the down peak at the start of the down-chirps
   * - ACQ_DET_THRESH
     - 0x00C0
     - 12.0
     - Detects a candidate from its accumulated up cells
   * - ACQ_CONF_THRESH
     - 0x00C0
     - 12.0
     - Confirms a candidate from its accumulated down cells

Candidates
----------

Each channel has two candidate entries. An entry is free or in one of the states OPEN, DETECTED, CROSSED, CONFIRMING and HELD, and holds:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ku
     - Folded up bin, fixed when the entry opens
   * - age
     - Windows since the entry opened or was last renewed by a loud up peak
   * - n
     - Number of up windows accumulated
   * - q0, q1, q2, q3
     - Sums of P[b0] to P[b3] of folded bin ku over the up windows
   * - e0, e1
     - Sums of the word powers of folded bins ku - 1 and ku + 2 over the up windows
   * - zu
     - Sum of mu over the same windows
   * - hist
     - Z_lo and Z_hi (see Fine offset) of the last L windows, and Y_lo and Y_hi at L = 1
   * - S
     - Sum of the phase products (see Fine offset)
   * - pu_prev, mu_prev
     - Up cell at ku and noise estimate of the last accumulated window
   * - Rc, kd
     - Coarse down-chirp start and folded down bin, set at the crossing
   * - r0, r1, r2, r3, zd
     - Sums of the four down powers of folded bin kd and of mu over the confirmation windows
   * - d0, d1
     - Sums of the down word powers of folded bins kd - 1 and kd + 2 over the confirmation windows
   * - kc
     - Number of confirmation windows, held at 7 once reached

Every window of an enabled channel updates the channel's entries in index order, and then may open one new entry. For an entry, Pu is the up cell of this window at ku, and for the window Pd = Cd[kq].

1. Every entry that is not free and not HELD adds one to its age.
2. An entry in DETECTED is a crossing candidate if Pd > Pu and 16 Pd >= ACQ_PRE_THRESH x mu. Its level counts a_prev and a_cur are then formed as given under Timing. If a_cur <= 5, or if L = 1, the entry crosses. It moves to CROSSED with Rc and kd as given under Timing, and stores nothing else of this window. If a_cur >= 6 and L >= 2, the up power at ku has not yet fallen to half its full level, the down peak is taken as noise and the entry goes on with step 4. At M = 1024 the level of a window is biased high by the long partial windows at both ends of the up-chirps, so the gate is not applied there.
3. An entry that was already in CROSSED before this window compares Pu with the down cell of this window at kd, Cd[kd]. If Pu >= Cd[kd], the crossing is taken back. The entry returns to DETECTED with every Z value in hist set to zero, and goes on with step 4. Otherwise it moves to CONFIRMING and goes on with step 5, so this window is its first confirmation window.
4. An entry in OPEN or DETECTED that did not cross adds this window's four up powers of ku to q0 to q3, its two outer word powers to e0 and e1, mu to zu and one to n, sets pu_prev and mu_prev, updates S and pushes Z_lo and Z_hi (and Y_lo and Y_hi at L = 1) into hist. An entry in OPEN with n >= L + 2 moves to DETECTED if 16 (q0 + q1 + q2 + q3) >= ACQ_DET_THRESH x zu. An entry in OPEN or DETECTED is freed when its age has reached 20N / M + 2 or its n has reached 63.
5. An entry in CONFIRMING adds this window's four down powers of kd to r0 to r3, its two outer down word powers to d0 and d1, mu to zd and one to kc. If the next grid point g + H is after Rc + 2N - 1 and kc >= L, this was its last confirmation window. It is then confirmed if 16 (r0 + r1 + r2 + r3) >= ACQ_CONF_THRESH x zd, resolved as below and moved to HELD, and freed otherwise. A HELD entry is freed when the sweep releases, suppresses or passes it on.
6. If 16 Cu[kp] >= ACQ_PRE_THRESH x mu, the up peak renews, restarts or opens entries. The folded distance between two bins is taken modulo H, in either direction. Every entry in OPEN or DETECTED whose ku lies within a distance of 8 from kp restarts at kp in any of three cases, tested exactly with n and the sums as step 4 left them. A peak is loud if 16 Cu[kp] >= 4 x ACQ_PRE_THRESH x mu.

   a. The entry is in OPEN at a distance of at least 2.
   b. n (Cu[kp] - 4 mu) >= 4 (q0 + q1 + q2 + q3 - 4 zu).
   c. The peak is loud, n >= 2, and Cu[kp] - 4 mu >= 4 (p - 4 m), where p and m are pu_prev and mu_prev as they were before this window.

   If the peak is loud, every entry near it that does not restart has its age set to 0. A restarted entry is in OPEN with ku = kp, its age set to 0 if the peak is loud and kept otherwise, and n, the sums, hist and S cleared, and stores nothing of this window. If no entry that is not free lies within a distance of 8, a new entry opens. It takes the lowest free entry, or else replaces the entry in OPEN with the largest age (the lower index on a tie). If both entries are in other states, nothing opens. The new entry starts in OPEN with ku = kp, age 0 and n = 0, and stores nothing of this window.

The window that opens an entry, the window that restarts it and the crossing window are not accumulated, so the detection and the confirmation tests see only windows that were not chosen for their peak. A confirmation sum that included the crossing window would be carried by that window's selected peak whenever the noise estimate falls after it, as it does at the end of a strong burst's data. The first window of a preamble often holds only a few of its samples, so its peak can lie several bins from the burst. Restarting moves such an entry to the burst once a full window arrives, and keeps sidelobes of a strong burst from opening a second entry. The confirmation windows are the windows after the crossing that end no later than about t_sync, located with the coarse start Rc, and at least L of them. With the crossing window left out, a crossing late in its half-window range would otherwise leave a single confirmation window at M = 512, too little at -12 dB.

An entry that noise or an earlier chirp opened near the bin of a burst before its preamble would otherwise carry what it holds into the burst. Its age would run out before the burst crosses, noise sums at a bin beside the burst would detect it there and place its up peak a bin away, and a chirp at the burst's bin would lower the level that the coarse start and the power P are measured against. Because the age counts from the last loud up peak near the entry, an entry lives until a strong burst crosses. A peak that is not loud leaves the age as it is. A quiet channel can show a weak steady up and down peak near bin 0, and an entry renewed by such peaks would live on until a down peak crossed it, often one of a burst's down-chirps, and give a confirmation of no burst. Case b takes over an entry within 8 bins that holds noise or a partial window, in DETECTED as well as in OPEN, so an entry that the noise sums and the skirt of the burst's first window have just detected beside the burst is restarted before it can cross. Case c restarts an entry whose previous window held less than a quarter of a loud peak, which is what the first loud window of a burst finds after noise, whatever the entry gathered before. Apart from noise, full up windows of one burst differ by less than a factor of two, so a burst does not restart its own entry once its windows are full. Another burst a few bins away, with twice the level of the one that an entry holds, does not take the entry over either. Case c applies only to a loud peak, because at -12 dB a single window's cell varies too much to stand for the previous level. Four times the opening threshold lies far above the level of a burst at -12 dB and far below that of a strong one. n is limited to 63 because the sums are built for 63 windows.

At -12 dB a single window's up cell varies by about a third of its level, so a noise peak in the down spectrum can pass Pd > Pu in the middle of the up-chirps. The level gate of step 2 rejects most of these, and the check of step 3 takes back the rest, because the window after a true crossing holds down-chirp only. Zeroing hist keeps the phase products to pairs of windows exactly L grid steps apart.

Timing
------

The crossing window is the first window whose centre lies after the start R of the down-chirps, because from there on the window holds more down-chirp than up-chirp. Noise can move the crossing by one window, so R is estimated from the up power at the fixed bin ku in the crossing window and in the window before it, where no peak search biases the value. A window whose centre is c holds up-chirp samples over a length of about M/2 + R - c, so its up signal power relative to a window full of up-chirp gives R - c. With the full level F = (q0 + q1 + q2 + q3) - 4 zu, accumulated over n windows, and a window's up cell Pu and noise estimate mu, let a8 be the number of k in 1 to 8 for which

.. math::

   256\, n\, (P_u - 4\mu) \ge (2k - 1)^2 F .

The counts a_prev of the previous window (pu_prev and mu_prev of the entry) and a_cur of the crossing window (Pu and mu) are formed this way. At L = 1, a_cur is then limited to 5, and a_prev is limited to 5 as well when a_cur = 0. A window with 3 <= a8 <= 7 gives the estimate c + (a8 - 4) M / 8 - 3M / 16, and a window with a8 = 8 gives none because it lies wholly inside the up-chirps. A count of 2 or less gives none either, because at -12 dB noise alone reaches it in a window with no up-chirp at all. The term 3M/16 removes the bias of the level, which comes from the windows at the start of the preamble that lower F and from the split of a partial window into fewer tones than a full one. With c1 = g1 - H + 1 the centre of the crossing window (grid point g1), the previous window (centre c1 - H) and the crossing window are tried in that order. Rc is the mean of two estimates, rounded down (arithmetic shift), or the single estimate if there is one. If there is none and a_prev <= 2, the previous window already held no up-chirp, the crossing came at least one window late, and Rc = c1 - 13M/16 - N/4. Otherwise Rc = c1 - H/2. The entry keeps Pu and mu of its last accumulated window for this purpose.

At L = 1 every window starts on the reference period and spans two chirps. A full up window holds each of the tones A and B in two runs one chirp apart, but the up-chirp part of the crossing window is a single run of tone B, frames c1 - H to R - 1. The cell takes in a larger share of such a run than the square of its length suggests, most of all for a tone between two bins, so for s0 from about 3N/4 on the crossing window reads up to two eighths high. A count of 7 would put Rc some 300 frames after R, beyond the N/2 within which R is chosen below, and the burst would be confirmed one chirp late. The limit puts the estimate at c1 - M/16 instead, which also suits the crossings one window early that occur for s0 below about N/5 with counts of 5 to 7. A count of 0 in the crossing window mostly means that the crossing came one window late, and the previous window then holds the single run, so its count is limited in the same way. The crossings that are not late and read 0 (s0 below about N/16) keep Rc within about N/5 of R with the limit.

The down bin kd is set at the crossing. A burst has its up and down tones s0 M / N bins apart, so the entry predicts its down bin as

.. math::

   k_g = \left(k_u + \left\lfloor (R_c \bmod N)\, M / N \right\rfloor\right) \bmod H .

A group peak k is a candidate if 2 Cd[k] >= Cd[kq], 16 Cd[k] >= ACQ_PRE_THRESH x mu and its folded distance from kq is more than 8. Starting from kd = kq, the group peaks are visited in group order, and a candidate replaces kd if its folded distance from k_g is smaller than that of kd. At L = 1 the start estimate is too coarse for this, and kd = kq.

Two bursts of one channel that reach their down-chirps in the same window give two down peaks of similar height. Taking kq alone would pair the up peak of one burst with the down peak of the other, which gives a confirmation at the mean of their offsets and N/4 away from their t_sync, and loses the burst. The prediction is not accurate enough to locate a down peak on its own, because Rc can be some 100 frames off at 14 dB, so it only chooses between peaks that stand out of the noise.

The start of the preamble modulo N, s0, comes from the peak positions (see Offset and ambiguity), in units of 1/256 frame. R is the value congruent to s0 modulo N that is nearest to Rc,

.. math::

   R = 256 R_c + \mathrm{wrap}\left((s_0 - 256 R_c) \bmod 256N\right),

where wrap maps a value of 0 to 256N - 1 into -128N to 128N - 1. Then t_sync = R + 256 x 2N, and the confirmation carries t_sync >> 8 as its frame and the low 8 bits as its fraction.

Offset and ambiguity
--------------------

The position of each peak is measured in 1/8 bin as the centroid of four neighbouring word powers, where the word power of folded bin k is P[k] + P[k + H]. The tones of a chirp window are shorter than the window, so their peaks are wider than those of a plain tone, and a ratio of two bins would pull the position toward the middle of the cell. For the up peak the four values, with the noise removed, are

.. math::

   v_{-1} = e_0 - 2z_u, \quad v_0 = q_0 + q_2 - 2z_u, \quad v_1 = q_1 + q_3 - 2z_u, \quad v_2 = e_1 - 2z_u,

where e0 and e1 are the sums of the word powers of folded bins (ku - 1) mod H and (ku + 2) mod H over the same windows as q0 to q3. With S the sum of the four values and K = -15 v_-1 + v_0 + 17 v_1 + 33 v_2, the position is m eighths above ku, where m is -8 plus the number of t in -7 to 16 for which K >= 2tS. This is the centroid rounded to the nearest eighth and limited to -8 to 16. If S <= 0, m = 4. All of it is computed exactly in integers.

The dominant half is the upper one if q2 + q3 > q0 + q1. The up position in eighths is U8 = (8 ku + m + 8H x upper) mod 8M, and the up frequency word is U = U8 x 2^29 / M. The down word D comes from r0 to r3, the down sums d0 and d1 of the word powers of (kd - 1) mod H and (kd + 2) mod H, zd and kd in the same way.

If the dominant halves are tone A (s0 < N/2) or both tone B (s0 >= N/2), then

.. math::

   d = (D - U) \bmod 2^{32}, \qquad s_0 = d \gg 15, \qquad f_c = U + (d \gg 1) - 2^{31} d_{31} \pmod{2^{32}},

with d >> 1 and d >> 15 taken as unsigned shifts and d_31 the top bit of d. s0 is in 1/256 frame and f_c is the coarse carrier offset.

Near s0 = N/2 the two tones of each window have nearly equal power, and noise may make tone B dominant in the up windows and tone A in the down windows or the reverse. The mean of the peaks is then wrong by 160 kHz and s0 by half a chirp (256 frames). At M = 1024 with the windows advancing exactly one chirp, a burst with s0 = N/2 puts equal split peaks at -160 and +160 kHz in every up and every down window, so this is the normal case there and not a rare one. The unit therefore chooses between the two hypotheses from the power ratio of the split peaks before anything uses fo or t_sync. With

.. math::

   w = \min(q_{lo}, q_{hi}) + \min(r_{lo}, r_{hi}), \qquad t = \max(q_{lo}, q_{hi}) + \max(r_{lo}, r_{hi}),

where q_lo = q0 + q1, q_hi = q2 + q3 and likewise for r, the peaks are balanced when 2w >= t. They are split when they are balanced or, at M = 1024 only, when

.. math::

   4 w \ge t + 6 (z_u + z_d),

which is a power ratio of 4 between the halves once the noise of the sums (2 zu + 2 zd in each of w and t) is taken out. At M = 256 and 512 the two tests are therefore the same. All of it is computed exactly in integers.

If the peaks are split and d_31 equals d_30 (s0 outside N/4 to 3N/4), the hypothesis with one split peak taken from the other half is the right one, and D is replaced by D + 2^31 before d, s0 and f_c are computed. Peaks that are split but not balanced are shifted only if the shift puts s0 within 5N/16 to 11N/16, that is, only if bits 31 to 28 of d are neither 0011 nor 1100. Peaks that are not split are paired as they are, dominant half with dominant half. Whenever the peaks are balanced, the two offsets f_c and f_c + 2^31 (320 kHz apart at the same t_sync) cannot be told apart by the power ratio, and the one with the smaller magnitude as a signed 32-bit value is kept (f_c on a tie). The confirmation is flagged as balanced, and the release may still take the other offset on a neighbour's evidence (see Release and duplicates). Between the two tests at M = 1024 the dominant up half is clear, so f_c needs no choice there.

Each way of pairing has its own range. Moving s0 into N/4 to 3N/4 is right only while s0 lies there, and pairing the dominant halves is right only while the down halves keep the order of the up halves. The split test places the boundary between the two. The cell power of a tone grows about with the square of its share of the window, not in proportion to it, so at s0 = N/4, where tone B holds a third of the samples of tone A, the weaker half carries only a fifth (M = 512) to an eighth (M = 1024) of the power of the stronger one. At M = 256 and 512 the confirmation windows hold whole down-chirps or several parts of them, the down halves keep their order up to near s0 = N/2, and a ratio of 2 puts the boundary near s0 = 0.37 N. At M = 1024 the single confirmation window holds only the later part of the two down-chirps, where tone B can have up to 2 s0 samples against N - s0 of tone A, so the down halves can change order from about s0 = 0.4 N on. A ratio of 4 moves the boundary there to about 0.32 N, which keeps it clear of both limits. Because that ratio reaches down to weak halves of only a few times the noise at low SNR, the noise is taken out of the sums first. The wider test is needed only for s0 from about 0.32 N to 0.68 N, so a shift that it alone asks for must land s0 there. An entry one bin off the line of a strong burst with s0 near 3N/4 sums halves that are biased toward each other, and the wider test can pass. Without the limit, such a burst would be shifted to s0 near N/4 and confirmed as its own image, half a chirp early and 160 kHz away. At M = 256 each window covers half a chirp and the split changes from window to window, so the sums of a given s0 lie closer together than at M = 512, and a larger ratio would move the boundary below N/4.

Fine offset
-----------

Windows one chirp apart see the same reference slice, so every bin value of the burst turns by 2 pi fo N between them. For the up bins of ku let Z_lo = X[b0] - X[b1] and Z_hi = X[b2] - X[b3], which add a tone between the two bins of a pair coherently. The sum

.. math::

   S = \sum \left( Z_{lo,w}\, Z^*_{lo,w-L} + Z_{hi,w}\, Z^*_{hi,w-L} \right)

runs over the accumulated up windows w, with exact products (I and Q of Z are 19-bit values). hist holds the Z values of the last L accumulated windows, and the values of window w - L are the oldest ones in hist before window w is pushed. hist is all zero when an entry opens or restarts, and is set to zero again when a crossing is taken back, so a product is either zero or formed from two windows exactly L grid steps apart. At L = 1 the sum also takes the same products of the pair sums Y_lo = X[b0] + X[b1] and Y_hi = X[b2] + X[b3], which hist holds beside the Z values. A window there spans two chirps, and each tone of a burst fills two runs one chirp apart whose phases differ by e^(j pi s0) from those of one steady tone. For s0 near 0 or N the runs fill most of the window, and where that factor is near -1 the two bins of the pair are in phase, so that Z cancels and the sum holds little beyond noise. The pair sums keep that part. With them S is twice the sum of the products of each of the four bins with itself one chirp earlier, which stays coherent whatever the relation between the bins. Its angle phi is found by the CORDIC below, in units of 2^-16 turn, and gives the offset modulo one chirp bin (1.25 kHz), f_p = phi x 2^7. The carrier offset of the confirmation is

.. math::

   f_o = f_c + \mathrm{sext}_{23}\left((f_p - f_c) \bmod 2^{23}\right),

which keeps f_c to within half a chirp bin and takes the rest from the phase. If S is zero, f_o = f_c.

The angle is computed as follows. Let m be the position of the highest set bit of max(|S_I|, |S_Q|) and k = max(0, m - 21). Start with x = S_I >> k, y = S_Q >> k and z = 0. If x < 0, negate x and y and set z = 2^15. Then for i = 0 to 15: if y >= 0, set x = x + (y >> i), y = y - (x >> i) and z = z + t_i, else x = x - (y >> i), y = y + (x >> i) and z = z - t_i, using the values of x and y from before the step on both right-hand sides. The arctangent table is t_i = floor(2^16 atan(2^-i) / (2 pi) + 1/2), that is 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0. phi is z modulo 2^16.

Ownership
---------

A channel owns the offsets with |f_o| <= 0x48000000, that is 180 kHz, the half channel spacing plus a margin of 20 kHz for the estimation error. A confirmation with a larger offset is discarded because a neighbour owns it, and is not counted as a duplicate. It also frees its entry.

Metric and power
----------------

The metric is min(65535, floor(16 (r0 + r1 + r2 + r3) / zd)), and 65535 if zd is zero. It is the confirmation's down power ratio in units of 1/16 of the noise estimate, exact to the last unit. The unit forms it by restoring division, one quotient bit per cycle.

The power of a confirmation is P = min(P_u, P_d), the smaller of its up and down signal powers per window. With the word powers w0 = q0 + q2 and w1 = q1 + q3 of folded bins ku and ku + 1, and x0 = r0 + r2 and x1 = r1 + r3 of kd and kd + 1,

.. math::

   P_u = \left\lfloor \frac{\max(0, \max(e_0 + w_0, w_0 + w_1, w_1 + e_1) - 4 z_u)}{n} \right\rfloor, \qquad
   P_d = \left\lfloor \frac{\max(0, \max(d_0 + x_0, x_0 + x_1, x_1 + d_1) - 4 z_d)}{k_c} \right\rfloor,

each formed the same way. Each takes the best pair of neighbouring folded bins of the four around the peak, because an entry one bin off the peak of its burst would otherwise carry clearly less power than a neighbour's view of the same burst. The down power is taken as well, because a neighbour that lies between two bursts whose tones fall into one folded cell sums the up power of both, while its confirmation windows hold only the burst that it crossed on. Every channel has the same noise level, so P compares one burst as seen by two neighbours directly. The ratio does not, because a neighbour that sees only part of a chirp through its filter also sees less noise-like power beside it, and its ratio can come out as high as the owner's. P decides between images (see Release and duplicates). It is kept with the held entry and is not part of the confirmation port.

Release and duplicates
----------------------

A confirmed entry stays HELD until it is due. It is due at the end of the first sweep whose grid point g satisfies g - F >= N/2 + 3H/2 + 64, with F its t_sync frame and the difference taken as a signed 32-bit value. By then every channel that sees the same burst, or an ambiguity image of it half a chirp away, has confirmed it as well, whatever its own coarse start estimate was. The delay from t_sync to the release is therefore about N/2 + 2H frames plus the sweep time (from about 600 frames at M = 256 to 1400 frames at M = 1024).

The hold cannot be shorter without losing images to the wrong channel. A channel confirms a burst in the sweep of its last confirmation window, which lies between F - N/2 - H and F + N/2, because its coarse start Rc may be up to N/2 from R. An image half a chirp early is confirmed first, and it loses to the burst only if the burst is held beside it when it falls due, because a confirmation that has been released is never taken back. The burst is confirmed up to N/2 + N/2 after the image's t_sync, so the image may not fall due before that. The sample ring therefore keeps RING_DEPTH = max(4M, 2048) frames, twice the max(2M, 1024) that a release in the sweep after the confirmation would need, so that the first data frame of a 20 ksym/s burst is still in the ring when plk_ctx starts its context.

When every channel of a sweep has been processed, the unit makes two passes. The first passes on the HELD entries of the channels that the sweep found disabled (see Channel enable). The second visits the remaining HELD entries in channel order and, within a channel, in index order, and skips those that are not yet due. The absolute frequency of an offset f of channel c is A = c x 2^31 + f (f sign-extended), taken modulo 2^(31 + log2 NUM_CH), which is NUM_CH x 320 kHz, so channel NUM_CH - 1 and channel 0 are neighbours like any other pair. For two offsets with their t_sync frames let dt be the difference of the frames and df the difference of the absolute frequencies, each taken as a signed value modulo its wrap. The two offsets are

* the same burst if |dt| <= 64 or ||dt| - N| <= 64, and |df| <= 2^24 (2.5 kHz), and
* ambiguity images of one burst if ||dt| - N/2| <= 64 and ||df| - 2^30| <= 2^24 (half a chirp and 160 kHz apart), or if |dt| <= 64 and ||df| - 2^31| <= 2^24 (320 kHz apart).

Every confirmation has its offset f_o as a hypothesis. A balanced confirmation (see Offset and ambiguity) has a second one, its other offset f_o' (f_o with the top bit inverted, 320 kHz away), if the channel owns it (|f_o'| <= 0x48000000, see Ownership). Magnitudes below are those of signed 32-bit offsets.

Two confirmations are images if their offsets f_a and f_b are ambiguity images, or if a pair of their hypotheses that takes at least one other offset is half a chirp and 160 kHz apart. Such a pair does not count at 320 kHz, because it would then join offsets 640 kHz apart, which are no image, or the same burst.

Before each pass, the HELD entries are marked in two rounds, and the marks hold for the whole pass. Take an entry c to beat an entry b as an image if c is another HELD entry of channels ch(b) - 1, ch(b) and ch(b) + 1, modulo NUM_CH, no hypothesis of c is the same burst as a hypothesis of b (step 1 below), and c wins against b by the image test of step 2 below, with b in the place of a and the marks not taken into account. A last release of one of those channels suppresses b as an image if it is the same burst as no hypothesis of b and is an image of b with the power described below. The first round marks every entry that another entry beats as an image or that a last release suppresses as an image. The second round marks every entry that an entry left unmarked by the first round beats as an image, or that a last release suppresses as an image. An entry marked by the second round is shadowed.

A due entry a of channel c is compared with every other HELD entry b (due or not) of channels c - 1, c and c + 1, modulo NUM_CH.

1. If a hypothesis x of a and a hypothesis y of b are the same burst, a and b are the same burst. The pairs (f_a, f_b), (f_a, f_b'), (f_a', f_b) and (f_a', f_b') are tried in this order, and the first pair that matches decides. b wins if |y| < |x|, or if |y| = |x| and b has the lower channel number or, in the same channel, the lower index.
2. Otherwise, if a and b are images and b is not shadowed, b wins on power, with P the power of each confirmation (see Metric and power). If the metric of a is at least 1024, b wins if 2 P_b >= 3 P_a and P_b > P_a. If it is below 1024, b wins if P_b > P_a, or if P_b = P_a and b has the lower channel number or, in the same channel, the lower index.

The entry a is suppressed if some b wins against it. It is also suppressed if the last confirmation released by channel c - 1, c or c + 1 in an earlier pass, with offset f_L and power P_L, is the same burst as a hypothesis of a, or is an image of a (f_L an ambiguity image of f_a, or half a chirp and 160 kHz from f_a') and either the metric of a is below 1024 or 2 P_L >= 3 P_a and P_L > P_a. Each suppressed entry pulses acq_dup_evt once.

A neighbour sees the burst of another channel only through the transition band of its filter, so an image usually carries clearly less power than its burst, while two real bursts that happen to lie 160 kHz and half a chirp apart, or 320 kHz apart at the same t_sync, have comparable power. The margin of one half keeps both of those. It applies only to a confirmation whose metric is at least 1024 (a down power 64 times the noise), because near the detection threshold P varies too much from window to window, and an image there would often be kept beside its burst. The other offset is what links the two confirmations of one burst that two channels resolve to opposite sides of the 320 kHz ambiguity, whether the owner confirms it at the same t_sync or one chirp away. The image tests take the other offset as well, because a balanced half-chirp image that kept the wrong one of its two offsets would otherwise never meet its own burst and would suppress the real bursts around it in turn. A balanced confirmation carries about half the power of an unsplit one at the same SNR, so a real balanced burst whose other offset lies half a chirp and 160 kHz from a real burst of a neighbouring channel can lose to it.

A channel between two bursts can confirm the alias of the stronger one, 320 kHz from its offset, and that alias can carry more power than the weaker burst on the channel's other side. The shadow marks keep such an alias from suppressing the weaker burst, because the alias itself loses to the burst that it is the image of, which nothing beats. The weaker burst is marked in the first round, by the alias, but not in the second, so it still suppresses its own alias on the channel beyond it. Two rounds decide a chain of up to four entries in which each beats the next as a pass in order of power would. In a chain of five, the fourth entry is suppressed but left unmarked, so the fifth is suppressed as well, as it was before the marks.

Every other due entry is released to plk_ctx. It is released with f_o' if it was the same burst as at least one HELD entry in step 1 and every such match used f_o', and with f_o otherwise. Its released offset and its power become the channel's last released confirmation once the sweep's release has finished. An entry released or suppressed in a pass stays a HELD entry for the tests of the later entries of that pass and is freed when the pass ends.

Released confirmations leave on acq_conf_valid in visiting order, one per accepted transfer. The values on the confirmation port are stable while acq_conf_valid is high and ctx_conf_ready is low. The next sweep does not start until the release has finished.

Channel enable
--------------

A channel takes part in every sweep, but only a channel whose bit of reg_ch_enable is set updates and opens candidates. While a channel's enable is low, its entries that are not HELD are free, so a disabled channel makes no new confirmation. A HELD entry stays, because its burst is already on air and its data has begun.

A sweep finds a channel disabled when the channel's enable is low as the sweep processes it, or was low at any time since the previous sweep processed it. Once every channel of that sweep has been processed, each HELD entry of the channel is passed on to plk_ctx, due or not, with acq_conf_disabled set. These entries are judged ahead of the due entries of the sweep, in channel order and within a channel in index order, by the same duplicate and image tests as a due entry, against every HELD entry of the neighbours (due or not) and their last released confirmations. An entry that loses is suppressed and pulses acq_dup_evt, so a burst that an enabled neighbour holds nearer its own centre stays with that neighbour and gives a complete record there. Each entry that wins becomes its channel's last released confirmation before the due entries are judged, so a neighbour's later confirmation of the same burst, or of its image, is suppressed against it as against any earlier release. A channel keeps its last released confirmation while it is disabled, and only a reset clears it.

plk_ctx ends a confirmation with acq_conf_disabled set as aborted at the channel's disable frame, or drops and counts it when no context is free (context manager chapter).

Because the unit processes a channel at some cycle inside the sweep, an enable change that lands while a sweep is running takes effect at a cycle that depends on the load. The reference model applies enables at grid points. It finds a channel disabled in the sweep of grid point g when its enable is low at g or an enable change after the previous grid point set it low, so a test changes enables only between sweeps.

Reset
-----

After reset every entry is free, no channel has a released confirmation, no sweep is running and the next grid point is M - 1. The thresholds come from the register file.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - chz_frame_tick
     - in
     - 1
     - Frame chz_frame_newest has been written to the ring
   * - chz_frame_newest
     - in
     - FRAME_W
     - Newest complete frame
   * - acq_ring_req
     - out
     - 1
     - Ring read request, held until the grant
   * - acq_ring_ch, acq_ring_frame
     - out
     - CHN_W, FRAME_W
     - Channel and frame of the read, stable while requested
   * - chz_acq_ring_gnt
     - in
     - 1
     - Grant pulse
   * - chz_acq_ring_rvalid, chz_acq_ring_rdata, chz_acq_ring_lost
     - in
     - 1, CPLX_W, 1
     - Read data two cycles after the grant, in grant order
   * - reg_ch_enable
     - in
     - NUM_CH
     - Effective channel enables
   * - reg_acq_pre_thresh, reg_acq_det_thresh, reg_acq_conf_thresh
     - in
     - THR_W
     - Thresholds
   * - acq_conf_valid
     - out
     - 1
     - Confirmation valid
   * - ctx_conf_ready
     - in
     - 1
     - plk_ctx accepts the confirmation
   * - acq_conf_ch
     - out
     - CHN_W
     - Channel
   * - acq_conf_tsync_frame, acq_conf_tsync_frac
     - out
     - FRAME_W, TFRAC_W
     - t_sync frame and fraction in 1/256 frame
   * - acq_conf_freq
     - out
     - FREQ_W
     - Carrier offset f_o
   * - acq_conf_metric
     - out
     - METRIC_W
     - Peak metric
   * - acq_conf_disabled
     - out
     - 1
     - The confirmation is passed on because its channel was disabled
   * - acq_dup_evt
     - out
     - 1
     - Pulse per suppressed duplicate

Hardware
--------

The unit is built from the modules below. Every multiply has registered inputs and outputs, and no adder is wider than 56 bits in one stage except the 65-bit and 73-bit sums of the product compares, which have a stage of their own.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - plk_acq
     - Grid points, sweep start, and the count of processed channels that starts the release. The newest frame is registered and compared with the next grid point one stage ahead of the start.
   * - plk_acq_reader
     - Ring read requests, one per grant, and the window buffer (one-read one-write RAM of 2M words of 32 bits, one half per channel)
   * - plk_acq_dechirp
     - Reads a full half twice, up then down, multiplies by the reference (plk_acq_chirp_rom) and feeds the FFT, then flushes the FFT with untagged samples after the last channel of a sweep
   * - plk_acq_fft, plk_acq_fft_bf, plk_acq_fft_tw
     - Single-path delay-feedback radix-2^2 pipeline. Every register advances only on an input sample, so a pause between channels costs nothing and blocks always enter at index 0. Delay lines above 4,096 bits use RAMs.
   * - plk_acq_spec
     - Spectrum buffer (2M words of 72 bits, X[k] and X[k + H] in one word, two banks of up and down spectra) and the scans that give mu, the peaks, the group peaks of the down spectrum, the four powers and two outer word powers at each entry's bins, and Z_lo and Z_hi (with Y_lo and Y_hi at M = 1024)
   * - plk_acq_cand
     - Entry table (one-read one-write RAM of 2 NUM_CH rows, state bits in flops) and the sequencer of steps 1 to 6
   * - plk_acq_mulcmp
     - Pipelined test of a b >= c d for the thresholds, the levels and the peak positions
   * - plk_acq_resolve, plk_acq_cordic
     - Peak positions, ambiguity, t_sync, fine offset with a fully pipelined 16-step CORDIC, ownership, and the metric and power by restoring division
   * - plk_acq_release
     - Hold RAM of the confirmed results with their power P, the last released confirmation of each channel with its power, the pass of the held entries of disabled channels, the shadow marks made before each pass, duplicate and image tests and the confirmation port

The spectrum of channel c goes to bank c mod 2. The dechirp stage starts a channel only when its bank has been scanned, so the scans and the entry updates of one channel overlap the FFT of the next. Because the FFT only advances on input, the down spectrum of a channel is complete only once the next channel has been fed, or once the flush after the last channel has pushed it out.

Verification
------------

The bound checker plk_acq_chk asserts the ring read handshake, that the FFT input and output step through whole blocks with one tag per block, the window buffer rules (no half is filled while it is full and no half is fed before it is full), that no spectrum bank is claimed or written while it is not its own, that a confirmation stays stable until it is accepted, that only held entries carry shadow marks, and that no confirmation, free or duplicate event leaves while the marks are made.

The unit testbench (dv/unit/acq) plays the filter bank. It completes a frame every 8 NUM_CH + 4 cycles, which is twice the real frame rate, grants the acquisition slots of the ring port and returns data two cycles after each grant. It accepts confirmations with random backpressure. Every confirmation and the number of duplicate events are compared with two references that are run on the same channel samples: the reference model (dv/model) and a Python implementation of this chapter (dv/unit/acq/acq_ref.py). A scene check compares the chapter's reference with the bursts of the scene: every burst must give exactly one confirmation at its owning channel (either neighbour for a burst exactly between two centres), with the t_sync error below 4 frames and the offset error below 700 Hz, and no other confirmation may appear. The scene samples pass through a stand-in for the filter-bank prototype (a Kaiser-windowed sinc, -6 dB at 320 kHz), so that a neighbour sees each burst as it would in the block.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus
   * - acq-fft
     - Random and tone blocks through the FFT with random stalls, against the array form, at M = 256, 512 and 1024
   * - acq-512, acq-256, acq-1024
     - 32 channels, ten bursts at 14 dB SNR: offsets of +/-150, +/-160 and +/-170 kHz, bursts exactly between channels 31 and 0 and between 15 and 16, centred bursts, and a burst with s0 = N/2 (the 160 kHz and half-chirp ambiguity at M = 1024)
   * - acq-ch16
     - 16 channels, three scenes on one build: a burst exactly between channels 15 and 0 and three others, the same scene with disables (test-acq-disable), and the same scene with the unit reset at frame 3,000, at frame 6,300 while the confirmation of the burst between channels 15 and 0 is held, and at frame 8,000 after every release. The frames then restart from 0, the first frame completes in the first cycle after the reset, and the replay must match both references again. In the scene with disables, channel 3 is disabled during a preamble, channel 11 is disabled at a grid point while its confirmation is held, and channel 7 is disabled and enabled again between two sweeps while its confirmation is held. The confirmations of channels 11 and 7 must be passed on at the next sweep with acq_conf_disabled set, and the images and the neighbour's copy of their bursts must be suppressed
   * - acq-wrap
     - 16 channels with the frame index started 7,168 frames before the 32-bit wrap and the unit's sweep grid moved with it after reset, one burst at the centre of channel 0 whose t_sync lies 20 frames after the wrap
   * - acq-entry
     - 16 channels at M = 256, two scenes on one build. In the first, four channels carry a lone up-chirp three chirps ahead of a 15 dB burst on the same carrier, beside two bursts alone, and the lone chirps must give no confirmation. In the second, bursts of 10 to 20 dB start after 4,000 to 9,500 frames of noise. Every burst must be confirmed with its offset within 312.5 Hz, a quarter bin
   * - acq-strong
     - 32 channels, 24 bursts at 20 dB of every symbol rate and roll-off, each followed by its whole RRC-shaped payload, 2.5 kHz and 155 kHz from a centre. Only preambles may be confirmed.
   * - acq-split
     - 32 channels at M = 1024, preambles half a chirp off the reference so that every window splits each chirp equally, centred and at +/-160 kHz
   * - acq-phase
     - 32 channels at M = 1024 with the odd channels disabled, 32 bursts at 14 dB within +/-48 kHz of the even channels in two rounds, whose preambles start 0.35 to 0.45 and 0.55 to 0.65 chirp into the reference period (most of them) and at 0.05, 0.25, 0.5 and 0.75 chirp
   * - acq-crossing
     - 32 channels at M = 1024 with the odd channels disabled, 32 bursts of 10 to 20 dB within +/-46 kHz of the even channels in two rounds after noise, whose preambles start 0.78 to 0.87 chirp into the reference period with tone B between two bins, so that the crossing window reads high. Every burst must be confirmed with its offset within a quarter bin (312.5 Hz)
   * - acq-phase-late
     - 32 channels at M = 1024 with the odd channels disabled, 32 bursts of 10 to 20 dB within +/-46 kHz of the even channels in two rounds after noise, at positive and negative offsets, whose preambles start 0.70 to 0.80 and 0.93 to 1.0 chirp into the reference period. Every burst must be confirmed at its t_sync with its offset within a quarter bin (312.5 Hz)
   * - acq-busy
     - 32 channels, eight rounds with two bursts on every channel near -80 and +80 kHz, each followed by a 160 ksym/s payload: neighbouring channels staggered, every channel at one t_sync, odd channels half a chirp later, and every preamble within 4 frames with the offsets of neighbouring channels kept clear of the image relation, each at 12 dB and at -6 dB
   * - acq-alias
     - Pairs of strong bursts two channels apart at nearly one offset and t_sync, the stronger 6 to 10 dB above the weaker, at 32 channels with M = 512 and 1024 and at 16 channels with M = 512. The channel between them sees the alias of the stronger burst 320 kHz from the weaker one, and both bursts must be confirmed on their own channels
   * - acq-shadow
     - 32 channels at M = 512 and 1024, five pairs of 160 ksym/s bursts two channels apart. The lower burst lies at +3,401 Hz from its centre at 10.9 dB SNR (16.9 dB Es/N0), and the upper one at +2,187 Hz, 15.8 frames later and 8 dB stronger. The channel between them confirms the upper burst half a chirp early with balanced peaks, 160 kHz from the lower burst. That image must neither be released nor suppress the lower burst
   * - acq-neighbours
     - 16 channels, three pairs of 15 dB bursts on neighbouring channels 320 kHz apart, 30 to 60 frames apart in t_sync. All six bursts are real and must be confirmed
   * - acq-release-review
     - 16 channels, three cases of the release rules, each on four channels of its own. A 14 dB burst lies 320 kHz above a 16.3 dB burst of the channel below and 40 frames ahead of it, and the channel above confirms its alias. A balanced 14 dB burst at +150 kHz with s0 = N/2 has a centred burst on the channel below, 160 kHz from its other offset, 270 frames later at 17.5 dB (M = 512) or 240 frames earlier at 14 dB (M = 1024). A balanced 14 dB burst at +150 kHz has a 17.5 dB burst 640 kHz below it and 60 frames later, which the channel between also confirms. At M = 1024 the scene holds the second case alone. Every burst must be confirmed on its own channel
   * - acq-review-cases
     - 32 channels, four scenes of design review cases 37, 38 and 40, each in four rounds on channels four apart. 32 pairs of bursts on one channel, the later 80 frames after the earlier and 50 kHz above it so that their up tones share a folded bin, half at 14 dB and half at -12 dB. In two scenes, 64 bursts at -12 dB at +/-150, +/-160, +/-170 and +/-200 kHz from a centre, each offset at start phases 0, 128, 256 and 384 frames into the reference period. 32 pairs of -12 dB bursts at one offset whose starts lie 512 or 1,024 frames apart. Every burst must be confirmed on its own channel
   * - acq-measure
     - Detection over 2,000 preambles at -12 dB SNR on the 32 channels of the default build, neighbours never carrying preambles at once, then false alarms over 10,000 noise-only windows, on the RTL and the reference model. make acq-measure-full counts the same in the chapter's Python reference, one preamble at a time.

The results below were measured with the rules of this chapter. In every scene of every test the RTL matched the chapter's reference and the reference model in every confirmation and in the number of duplicate events.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Quantity
     - Result
   * - Detection at -12 dB, M = 512, on the RTL with 32 channels (make test-acq-measure)
     - 94.75 % (1,895 of 2,000), below the 99 % target
   * - Detection at -12 dB, M = 512, one preamble at a time in the chapter's reference (make acq-measure-full)
     - 96.45 % (1,929 of 2,000), below the 99 % target
   * - Detection at -12 dB, M = 1024, in the reference model with 32 channels (make acq-measure-model)
     - 84.90 % (1,698 of 2,000), below the 99 % target. The misses are 190 down-chirp starts one chirp away from the truth, 67 preambles with no confirmation and 45 ambiguity images. 0 false alarms in 10,016 noise-only windows, and 167 confirmations of no burst
   * - False alarms on noise at -12 dB, M = 512
     - 0 in 10,016 windows (make test-acq-measure), 0 in 10,000 (make acq-measure-full)
   * - Residual error of detected preambles at -12 dB (make acq-measure-full)
     - offset 9.5 Hz rms and 87 Hz largest, t_sync 0.22 frame rms (10.6 Hz, 146 Hz and 0.25 frame on the RTL run)
   * - Longest sweep, 32 channels (make test-acq-512, test-acq-1024)
     - 39,038 cycles at M = 512 and 74,040 at M = 1024, 75 and 142 frames of 520 cycles against 256 and 512 available. The pass over the held entries of disabled channels adds 66 cycles at 32 channels, and each held entry that it judges takes as long as a due entry. Before each of the two passes the shadow marks take two rounds over every held entry, each of 65 cycles at 32 channels and 26 more for each held entry
   * - Scene checks (make test-acq-512, test-acq-256, test-acq-1024, test-acq-ch16, test-acq-wrap, test-acq-split, test-acq-phase, test-acq-crossing, test-acq-phase-late, test-acq-entry, test-acq-alias, test-acq-shadow)
     - Every burst as required in every scene
   * - Strong bursts with payloads (make test-acq-strong)
     - 23 of 24 bursts right, 1 confirmation of no burst
   * - Two bursts on every channel (make test-acq-busy)
     - 180 of 512 bursts right, 186 confirmations of no burst
   * - Alias pairs (make test-acq-alias)
     - Every burst right and nothing else released: 16 of 16 at 32 channels with M = 512 and 1024, 8 of 8 at 16 channels
   * - Half-chirp alias between two bursts (make test-acq-shadow)
     - 10 of 10 bursts right at M = 512 and 1024, and nothing else released
   * - Neighbouring bursts 320 kHz apart (make test-acq-neighbours)
     - 6 of 6 bursts right, 2 confirmations of no burst
   * - Release cases (make test-acq-release-review)
     - 4 of 6 bursts right at M = 512 and 1 of 2 at M = 1024, no confirmation of no burst. The weaker burst of the 320 kHz pair is lost and its alias is released, and the balanced burst beside a centred burst half a chirp away is lost on power at both sizes. The balanced burst 640 kHz above a stronger one and that burst are both right
   * - Design review cases 37, 38 and 40 (make test-acq-review-cases)
     - No pair of bursts that share a folded up bin gives both (29 of 64 bursts right, 11 confirmations of no burst), and no pair at one offset 512 or 1,024 frames apart gives both (25 of 64 right, 5 of no burst). 63 of 64 bursts at -12 dB near a channel edge are right, and the other is released at its 320 kHz alias by the channel beside its owner

On the RTL run of test-acq-measure the misses are, in the order of their count, no confirmation, mostly from a confirmation test that fails on too few or too weak down windows (56), an ambiguity image in place of the burst (30), a down-chirp start one chirp away from the truth (18) and an inaccurate one (1). The same run also gives 148 confirmations of no burst on channels that take in the preambles of both neighbours at once. An ideal detector that knows the chirp grid and sums the eight up-chirps without phase detects every preamble of the same trials with a wide margin (dv/pymodel/plk_acq_float.py), so the loss lies in locating the down-chirps and in the confirmation, not in the detection of the up-chirps.

The confirmation of no burst in acq-strong is an alias two channels away through the stop band of the filter bank, which no relation between neighbours catches. The missed burst lies at -155 kHz from channel 31, which confirms it with balanced peaks. Its other offset, 320 kHz higher, coincides with a balanced image on channel 0 of another burst 640 kHz away whose t_sync is 62 frames later. That image lies nearer its own channel centre, so the burst is suppressed as its duplicate.

In acq-alias and acq-shadow the stronger burst of a pair beats the alias or image on the channel between, that entry beats the weaker burst, and the weaker burst beats its own image on its other side. The second round of marks leaves the weaker burst unmarked, so that image is suppressed (see Release and duplicates).

In acq-busy most losses have no confirmation at all. A channel has two entries, while at full load it sees its own two bursts and those of both neighbours through the transition band, so entries of the neighbours' bursts keep its own bursts from opening. Results are kept in the known-issues list of the block while a target is missed.
