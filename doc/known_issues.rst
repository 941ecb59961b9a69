Known issues
============

This list holds every test that fails, every target that is not met, every feature that is not built yet and every weakness found by a test, a proof or by reasoning. A failing test listed here does not fail make test, which reports it on a line of its own. Each entry gives the make target or the finding and the reason.

Failing tests
-------------

* Test ``test-acq-measure``: detection at -12 dB SNR per channel sample is 94.55 % on the RTL, below the target (see Targets). Of the 109 misses, 57 have no confirmation, 32 are released as ambiguity images, 19 have t_sync one chirp off and 1 is inaccurate. The same run gives 151 confirmations of no burst, on channels that take in the preambles of both neighbours at once.
* Test ``test-acq-strong``: 23 of 24 strong bursts are right. The burst at -475 kHz is suppressed through its other offset by a balanced image on channel 0 of a burst 62 frames later, and two confirmations of no burst come from aliases beyond a channel's Nyquist edge (channel 15 at t_sync 5771, channel 17 at t_sync 30721). The RTL agrees with the model and the chapter's reference, so the rules are at fault.
* Test ``test-acq-busy``: 179 of 512 bursts are confirmed right and 188 confirmations of no burst appear, with the RTL equal to the model and the chapter's reference. At full load a channel sees its own two preambles and its neighbours' at once but has two candidate entries, so most misses get no confirmation at all, and in the rounds started together the neighbours' bursts fall into the channel's own folded cells. At -6 dB the round with one t_sync is confirmed half a chirp early on every channel (design review cases 23 and 24).
* Test ``test-tb-acq-edge-default``: the 11 edge bursts give bit-exact records, but two extra truncated records appear (channel 29 at t_sync 8192 with no burst nearby, and channel 2 at t_sync 13174 inside a preamble whose record comes from channel 1, 648 frames away).
* Test ``test-tb-capacity``: two 160 ksym/s bursts on each of the 32 channels near -80 and +80 kHz, with every preamble starting within 4 frames (seed 91), give 40 confirmations and 21 complete records for 64 bursts, so at most 26 of the 64 contexts are busy at once. With exact offsets, so that neighbouring bursts are 320 kHz apart (seed 92), they give 47 confirmations, 16 complete records and a peak of 47. Acquisition loses the bursts (test-acq-busy, design review cases 23 and 24). Every record equals the model, with no overrun, no ring truncation and every context freed once.

Targets not met
---------------

=====================================  =============================================  =====================================================================
Target                                 Figure                                         Where measured
=====================================  =============================================  =====================================================================
Detection >= 99 % at -12 dB            94.55 % over 2,000 preambles on the RTL        make test-acq-measure
Detection, chapter's reference         96.35 % over 2,000 preambles                   make acq-measure-full
Capacity, 64 contexts busy             26 of 64 at the peak, 47 with exact offsets    make test-tb-capacity
Coverage in CI                         not run in CI, no complete run                 make coverage (see Not built yet)
=====================================  =============================================  =====================================================================

Acquisition has had two rounds of rework against the detection target. The misses lie in locating the down-chirps and in confirmation, not in up-chirp detection, because an ideal floating-point detector on the same trials (dv/pymodel/plk_acq_float.py) detects every preamble.

Not built yet
-------------

* Coverage: make coverage has not been run in full, and a complete run is estimated at about three hours at two jobs, mostly the coverage builds of the top level, so it is not part of make ci. Over the 17 tests that were run, five cover points are not hit (c_take_back, c_queue_two, c_free_alloc, c_late_sync and c_in_stall), and the cover points added to the acquisition checker since then have not been measured (doc/coverage.rst).
* The acquisition hold and the sample ring were not brought back to max(2 x ACQ_N, 1024) frames. Acquisition still holds confirmations up to CHIRP_N / 2 + 3 x ACQ_N / 4 + 64 frames after t_sync, and the ring stays at max(4 x ACQ_N, 2048) frames, because an image half a chirp early can only lose while the real burst is held beside it (acquisition chapter).
* make ci took 40 minutes in a clean clone on an 8-core host (.ci/run), above the half-hour aim. make test took about 27 minutes, with test-tb-reconfig (16 minutes) as the longest test, and make mutants about 20 minutes after it, because the two targets run one after the other.
* Only plk_in has been taken into layout, and its detailed routing has not finished. No unit has been checked for hold or at the BC corner after routing, and no synthesized netlist has been simulated (doc/implementation.rst).
* Acquisition has two candidate entries per channel, which cannot hold the four or more preambles a channel sees at full load. A copy of the chapter's reference with four entries confirmed 49 of 64 bursts of a full-load probe, against 32 with two, but the change to plk_acq, its model and its release order was not made.
* Nothing proves that a context's CLOSE token follows its end within a bound. The bounds a_token_progress (57 cycles after the revisit time) and a_close_progress (88 cycles) hold only in the simulation run of make test-formal, and their formal task is a bounded check of 24 cycles from reset, which ends before any context can be owed a token. k-induction did not close without an invariant that ranks the token arbiter's state. START progress (18 cycles) and record progress through plk_out (free within 424 cycles of the CLOSE) are proved (doc/formal.rst).
* The progress checks assume at most one end report and one loss report per running context, no report for a context whose START waits on the token port, no channel disable while a confirmation is being allocated, and chz_tok_ready and m_axis_tready high in one of every four cycles, so an abort right after a confirmation is not covered by them.

Weaknesses
----------

* Two real bursts on neighbouring channels whose absolute frequencies are 320 kHz apart within 64 frames of t_sync, or 160 kHz apart with t_sync half a chirp apart, are both released only when the metric is at least 1024 and their powers are within a factor of 1.5. Otherwise one is dropped and counted as a duplicate, and a burst with balanced peaks can lose to its own stronger half-chirp image (design review cases 18, 27 and 32).
* Design review cases 23 to 30 and 32, found by a review of the acquisition rules changed for full load, are open. Each is in the review table with its failing case and the fix it needs.
* Disabling a channel frees its acquisition entries and forgets its last release, so images of its strong burst in the neighbours can be released as records, and a neighbour's balanced confirmation can be released 320 kHz off (design review cases 21 and 30).
* A balanced confirmation whose other offset matches a separate burst one chirp away is suppressed as its duplicate, so that burst is lost (design review cases 19 and 28).
* The 320 kHz ambiguity of a burst beyond +/-160 kHz whose preamble starts near mid-chirp is resolved only when a neighbour also confirms the burst.
* In test-tb-full on the default build, 8 of the 64 bursts that fill the contexts get no record of their own. Mistaken confirmations up to 296 frames and 185 kHz away, along the chirp's slope of 625 Hz per frame, take their contexts, and one burst on channel 26 gives two complete records (t_sync 10676 and 10648). The model agrees with every record. The top-level tests match records by channel and t_sync within half a chirp.
* The symbol buffer keeps the shadow phase of a data symbol to 2^-7 turn, so a symbol takes 39 bits, not 32, and the buffer holds 1,317,888 bits against the 1,081,344 of 32-bit symbols. It fills the 39-bit words of the same 18 macros that 32-bit symbols would take.
* plk_tim follows a symbol-clock drift of up to 2 x 10^-4 symbol per symbol (test-chain). Near 3 x 10^-3 the symbol grid can slip by a symbol.
* The sync word is missed when 4 of its 31 differential decisions are wrong: 1 of 1,470 bursts at Eb/N0 = 6.89 dB and 3 of 588 at 5.89 dB in a model run, none at 7.39 dB.
* Loss of lock is decided on the pilot phase error alone, so a burst that stops transmitting ends about six pilot blocks later and its last segments carry noise. Of bursts that fade out, about 3 % survive 17 noise blocks and give a complete record of noise.
* With a pilot spacing of 32 to 128 symbols at 80 and 160 ksym/s, the rate estimate is mostly noise, up to about ten times the +/-1 kHz/s range, and it is fed back to plk_rot (test-tb-chain). The bits are still right in the tests.
* The config-crossed and overrun flags follow the exact span only while at most four swaps or overruns fall between a preamble's first frame and its allocation. A reset of plk_ctx alone also clears the kept frames.
* When more than 16 frame ends are pending as zeros at once, the later frame ends take the arrival time of the newest sample that became pending before their zero is written, which depends on internal timing. The model does not follow it, so a test must keep t_sync frames out of floods longer than about 16 x NUM_CH/2 lost samples.
* A context is truncated on a ring overrun only when the input runs faster than its rated rate at 16 channels with more than about 50 running contexts, because the filter bank then writes a frame every 199 cycles (test-tb-ring-trunc).
* The whole block is timed only after floorplan (make synth), with no wires and no fanout buffering. The worst paths, +609 ps in plk_acq and +728 ps in plk_pil, may not survive placement, which cost plk_in about 500 ps. plk_acq, plk_pil and plk_in have changed since that run. On their own they give +896.9 ps with 214,710 cells (make -C syn unit-acq), +636.8 ps with 71,814 cells (make -C syn unit-pil) and +1,025.2 ps with 16,254 cells (make -C syn unit-in) after floorplan, but make synth was not repeated.
* plk_reg keeps its shadow, current and previous banks (6,144 bits) in flip-flops, 65,574 cells. A RAM with per-channel slot pointers would need the commit proof harness in dv/formal, which observes the banks as registers, to follow it.
* The mutant in row 25 of dv/mutants/table.tsv (plk_acq_release) survives its tests since the released arrays are reset, and has no equivalence proof.
* The write-queue cover point for two waiting writes in plk_cpi (c_queue_two) is not reached by test-pil or test-chain.
* The pilot-stage testbench (dv/unit/pil/plk_pil_tb.sv) counts held closes from plk_cpi's internal signal i1_hold, so it depends on an RTL name rather than on the ports.
