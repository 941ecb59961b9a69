Known issues
============

This list holds every test that fails, every target that is not met, every feature that is not built yet and every weakness found by a test, a proof or by reasoning. A failing test listed here does not fail make test, which reports it on a line of its own. Each entry gives the make target or the finding and the reason.

Failing tests
-------------

* Test ``test-acq-measure``: detection at -12 dB SNR per channel sample is 94.55 % on the RTL, below the target (see Targets). Of the 109 misses, 53 have no confirmation (failed confirmations on weak down-chirp windows), 34 are released as ambiguity images, 19 have t_sync one chirp off, 2 are released by a channel that is not the nearest and 1 is inaccurate. The same run gives 154 confirmations of no burst, on channels that take in the preambles of both neighbours at once.
* Test ``test-acq-strong``: 21 of 24 strong bursts pass. A burst at -475 kHz is released by channel 30 with its offset 320 kHz off instead of by channel 31, and two confirmations of no burst come from aliases beyond a channel's Nyquist edge (channel 15 at t_sync 5771, channel 17 at t_sync 30721). The RTL agrees with the model and the chapter's reference, so the rules are at fault.
* Test ``test-tb-acq-edge-default``: the 13 edge bursts give bit-exact records, but two extra truncated records appear (channel 29 at t_sync 8192 with no burst nearby, and channel 2 at t_sync 13174 inside a preamble whose record comes from channel 1, 648 frames away).
* Test ``test-tb-full``: the 8-context scene passes, but in the default build the 65 bursts at 12 dB (two rounds on all 32 channels and one more) gave only 63 confirmations while the output was stalled, so the 64 contexts never filled and no drop was counted. Acquisition missed a burst of a round in which neighbouring channels carry preambles at once, the weakness that test-acq-measure also shows.
* Test ``test-tb-capacity``: two 160 ksym/s bursts on each of the 32 channels use at most 51 of the 64 contexts at once (seed 91), because acquisition gives about 60 of the 64 bursts a record near t_sync, and 10 of those end early on loss of lock where the second burst's chirps lie over the first burst's data. Seed 93 reached 54 and also gave two records with zero LLRs, probably from the same plk_llr clamp.
* Test ``test-tb-reconfig``: the bystander compare passes, but 7 of 501 records of the run with commits differ from the model. Four of them had LLRs of zero from one segment on with an SNR word near 0xA6C0, because plk_llr compared its noise estimate as unsigned and did not clamp a slightly negative estimate to 1. That compare is now signed, which test-chain, test-pil and test-pil-small pass, but this test has not been run with the fix, and no unit test reproduces the case yet. The others are sync-not-found records with bit 31 of the frequency word set, and one record that the model does not make.

Targets not met
---------------

=====================================  =============================================  =====================================================================
Target                                 Figure                                         Where measured
=====================================  =============================================  =====================================================================
Detection >= 99 % at -12 dB            94.55 % over 2,000 preambles on the RTL        make test-acq-measure
Detection, chapter's reference         96.8 % over 2,000 preambles                    make acq-measure-full
Capacity, 64 contexts busy             51 of 64 at the peak                           make test-tb-capacity
Coverage in CI                         not run in CI, no complete run                 make coverage (see Not built yet)
=====================================  =============================================  =====================================================================

Acquisition has had two rounds of rework against the detection target. The misses lie in locating the down-chirps and in confirmation, not in up-chirp detection, because an ideal floating-point detector on the same trials (dv/pymodel/plk_acq_float.py) detects every preamble.

Not built yet
-------------

* Coverage: make coverage has not been run in full, and a complete run is estimated at about three hours at two jobs, mostly the coverage builds of the top level, so it is not part of make ci. Over the 17 tests that were run, five cover points are not hit (c_take_back, c_queue_two, c_free_alloc, c_late_sync and c_in_stall), and test-acq-measure writes no coverage data (doc/coverage.rst).
* The acquisition hold and the sample ring were not brought back to max(2 x ACQ_N, 1024) frames. Acquisition still holds confirmations up to CHIRP_N / 2 + 3 x ACQ_N / 4 + 64 frames after t_sync, and the ring stays at max(4 x ACQ_N, 2048) frames, because an image half a chirp early can only lose while the real burst is held beside it (acquisition chapter).
* CNT_RING_TRUNC and IRQ_STATUS.RING_TRUNC are checked only at zero at the top level, because no top-level test overloads the chain.
* Only plk_in has been taken into layout, and its detailed routing has not finished. No unit has been checked for hold or at the BC corner after routing, and no synthesized netlist has been simulated (doc/implementation.rst).
* Nothing proves that every context is eventually closed. The proofs cover safety properties only (doc/formal.rst).

Weaknesses
----------

* Two real bursts on neighbouring channels whose absolute frequencies are 320 kHz apart within 64 frames of t_sync, or 160 kHz apart with t_sync half a chirp apart, are taken as images of one burst, and one is dropped and counted as a duplicate (design review case 18).
* Disabling a channel frees its acquisition entries and forgets its last release, so images of its strong burst in the neighbours can be released as records (design review case 21).
* A confirmation with balanced peaks can still give two records when the owner confirms the burst one chirp earlier and is released first, and it can be moved onto a different burst 320 kHz away (design review cases 19 and 20).
* The 320 kHz ambiguity of a burst beyond +/-160 kHz whose preamble starts near mid-chirp is resolved only when a neighbour also confirms the burst.
* Preambles at 12 dB are also confirmed about 200 frames early in test-tb-full (channels 0 and 3), in the model as in the RTL, and such confirmations take contexts. The top-level tests match records by channel and t_sync within half a chirp.
* The symbol buffer keeps the shadow phase of a data symbol to 2^-7 turn, so a symbol takes 39 bits, not 32, and the buffer holds 1,317,888 bits against the 1,081,344 of 32-bit symbols. It fills the 39-bit words of the same 18 macros that 32-bit symbols would take.
* plk_tim follows a symbol-clock drift of up to 2 x 10^-4 symbol per symbol (test-chain). Near 3 x 10^-3 the symbol grid can slip by a symbol.
* The sync word is missed when 4 of its 31 differential decisions are wrong: 1 of 1,470 bursts at Eb/N0 = 6.89 dB and 3 of 588 at 5.89 dB in a model run, none at 7.39 dB.
* Loss of lock is decided on the pilot phase error alone, so a burst that stops transmitting ends about six pilot blocks later and its last segments carry noise. Of bursts that fade out, about 3 % survive 17 noise blocks and give a complete record of noise.
* With a pilot spacing of 32 to 128 symbols at 80 and 160 ksym/s, the rate estimate is mostly noise, up to about ten times the +/-1 kHz/s range, and it is fed back to plk_rot (test-tb-chain). The bits are still right in the tests.
* The config-crossed and overrun flags follow the exact span only while at most four swaps or overruns fall between a preamble's first frame and its allocation. A reset of plk_ctx alone also clears the kept frames.
* The ingest and interface chapters give different timestamps for a frame whose last sample is lost while the FIFO is full (design review case 22).
* The whole block is timed only after floorplan (make synth), with no wires and no fanout buffering. The worst paths, +609 ps in plk_acq and +728 ps in plk_pil, may not survive placement, which cost plk_in about 500 ps.
* plk_reg keeps its shadow, current and previous banks (6,144 bits) in flip-flops, 65,574 cells. A RAM with per-channel slot pointers would need the commit proof harness in dv/formal, which observes the banks as registers, to follow it.
* The mutant in row 25 of dv/mutants/table.tsv (plk_acq_release) survives its tests since the released arrays are reset, and has no equivalence proof.
* The mutant in row 27 of dv/mutants/table.tsv (plk_acq_spec, reset inverted) is not run in make mutants. It stops the sweeps, and the acquisition testbench's cycle watchdog of 200,000,000 cycles would fire only after the 15-minute limit of the mutant run, which does not count as a kill. The watchdog needs a bound near the scene's own length.
* The write-queue cover point for two waiting writes in plk_cpi (c_queue_two) is not reached by test-pil or test-chain.
* The top-level testbench binds only plk_top_chk and plk_grid_chk, so the unit checkers (plk_cpi_chk and the others) run only in the unit tests.
