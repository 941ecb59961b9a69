Known issues
============

This list holds every test that fails, every target that is not met, every feature that is not built yet and every weakness found by a test, a proof or by reasoning. Each entry gives the make target or the finding and the reason.

Under each failing test, the checks that fail are listed by the start of the message that each prints after FAIL. make test and make ci report such a test on a line of its own and do not fail on it, as long as every check that fails is listed. Any other failed check of the test fails the run, and so does a failure with no failed check reported (a crash, a time-out, a watchdog or an assertion).

Failing tests
-------------

* Test ``test-acq-measure``: detection at -12 dB SNR per channel sample is 94.75 % on the RTL, below the target (see Targets). Of the 105 misses, 56 have no confirmation, 30 are released as ambiguity images, 18 have t_sync one chirp off and 1 is inaccurate. The same run gives 148 confirmations of no burst, on channels that take in the preambles of both neighbours at once. No up peak at -12 dB is loud, so of the rules that differ from counting the age from the opening only the restart at four times an entry's mean excess and the limit on n act here.

  It fails this check:

  - ``detection below 99 %``

* Test ``test-acq-strong``: 23 of 24 strong bursts are right. The burst at -475 kHz is suppressed through its other offset by a balanced image on channel 0 of a burst 62 frames later, and a confirmation of no burst comes from an alias beyond a channel's Nyquist edge on channel 17 (t_sync 30721). The RTL agrees with the model and the chapter's reference, so the rules are at fault.

  It fails this check:

  - ``reference against the scene``

* Test ``test-acq-busy``: 180 of 512 bursts are confirmed right and 186 confirmations of no burst appear, with the RTL equal to the model and the chapter's reference. At full load a channel sees its own two preambles and its neighbours' at once but has two candidate entries, so most misses get no confirmation at all, and in the rounds started together the neighbours' bursts fall into the channel's own folded cells. At -6 dB the round with one t_sync is confirmed half a chirp early on every channel (design review cases 23 and 24).

  It fails this check:

  - ``reference against the scene``

* Test ``test-acq-neighbours``: all six bursts are right, but channels 5 (+139.4 kHz, t_sync 7083) and 9 (+178.1 kHz, t_sync 7082) release confirmations of no burst. Each lies 236 to 276 frames before the two bursts of its pair and about 150 kHz and 170 kHz from them, so it is no ambiguity image of either within the 2.5 kHz tolerance, and no rule removes it. The rules before the shadow marks gave the same two confirmations. The RTL agrees with the model and the chapter's reference.

  It fails this check:

  - ``reference against the scene``

* Test ``test-acq-release-review``: at ACQ_N = 512, 4 of 6 bursts are right, and at ACQ_N = 1024, 1 of 2, with no confirmation of no burst. The burst of channel 2 (+10 kHz, t_sync 5780, 14 dB) loses on power as a 320 kHz image to the 16.3 dB burst of channel 1 (+10 kHz, t_sync 5820), and because that marks it shadowed, its alias on channel 3 (+9,999 Hz, t_sync 5780), which no other neighbour beats, is released. The balanced burst of channel 7 (+150 kHz, s0 = N/2, 14 dB) has its other offset 160 kHz from the centred burst of channel 6 (-10 kHz) half a chirp away, which carries 3.0 times its power at ACQ_N = 512 (17.5 dB) and 2.1 times at 1024 (14 dB). It is suppressed as an image of that burst, and the copy on channel 8 is suppressed as its duplicate. The balanced burst of channel 12 and the 17.5 dB burst of channel 10, 640 kHz below it, are both right. The RTL agrees with the model and the chapter's reference.

  It fails this check:

  - ``reference against the scene``

* Test ``test-acq-review-cases``: the scenes of design review cases 37, 38 and 40 at 32 channels and ACQ_N = 512 lose bursts, with the RTL equal to the model and the chapter's reference in every confirmation and duplicate count. Two bursts of one channel 80 frames and 50 kHz apart, whose up tones share a folded bin (case 37), feed one entry, which confirms at most one of them, so none of the 32 pairs gives both. At 14 dB every pair gives exactly one burst, the earlier in 6 pairs and the later in 10. At -12 dB 13 of the 32 bursts are right and 3 pairs give none. For example, channel 0 carries 14 dB bursts at -16.8 kHz (t_sync 6821.55) and +33.2 kHz (t_sync 6901.55) and confirms only the first. A lost burst can leave a half-chirp image on a neighbour or on its own channel, 160 kHz and about 256 frames from the burst, which nothing suppresses because the burst is not held. The scene has 11 such confirmations of no burst, and channel 15 releases the 320 kHz alias of the lost +37.5 kHz burst of channel 14 at t_sync 25239. Of the 64 bursts at -12 dB near a channel edge (case 38), 63 are right and no confirmation of no burst appears. The burst 200 kHz above the centre of channel 24 (t_sync 7424, start phase 0) is confirmed with balanced peaks both by its owner, channel 25, at -119,991 Hz and by channel 24 at -120,009 Hz, which lies 320 kHz below the burst at the same t_sync. The two are images, both metrics are below 1024 and channel 24 carries the larger power (5,984 against 4,957), so the owner is suppressed and the burst is released 320 kHz below its frequency. Two -12 dB bursts of one channel at one offset (case 40) also feed one entry, and none of the 32 pairs gives both. With starts 512 frames apart, 4 pairs give the first burst, 9 the second and 3 neither, and with starts 1,024 frames apart, 1, 11 and 4. Four pairs 1,024 frames apart give a confirmation one chirp after the first t_sync and one chirp before the second, such as channel 13 at -15,193 Hz with t_sync 15517.43 and 16541.43, confirmed at 16029.6. A half-chirp image of a lost burst gives a fifth confirmation of no burst.

  It fails this check:

  - ``reference against the scene``

* Test ``test-tb-acq-edge-default``: the 11 edge bursts give bit-exact records, but two extra truncated records with no LLRs match no burst: channel 29 at t_sync 8192 and channel 2 at 13174 (inside a preamble whose record comes from channel 1, 648 frames away). Both come from an entry at folded bin 0 or 255, which a weak steady up and down peak near bin 0 of a quiet channel opens and detects. On channel 29 it crosses on that peak's own down cell and confirms at -59 Hz. On channel 2 it crosses on the down peak of the channel's burst at bin 119, one chirp before the burst's down-chirps, and confirms at -85 kHz. The RTL agrees with the model in every record.

  It fails these checks:

  - ``13 records seen (expected 11)``
  - ``record ch 29 ctx 6 tsync 8192.192 status 41 epoch 1 count 0 belongs to exactly one burst (0)``
  - ``record ch 2 ctx 7 tsync 13174.160 status 41 epoch 1 count 0 belongs to exactly one burst (0)``

* Test ``test-tb-capacity``: two 160 ksym/s bursts on each of the 32 channels near -80 and +80 kHz, with every preamble starting within 4 frames (seed 91), give 40 confirmations and 21 complete records for 64 bursts, so at most 26 of the 64 contexts are busy at once. With exact offsets, so that neighbouring bursts are 320 kHz apart (seed 92), they give 47 confirmations, 16 complete records and a peak of 47. Acquisition loses the bursts (test-acq-busy, design review cases 23 and 24). Every record equals the model, with no overrun, no ring truncation and every context freed once.

  It fails these checks:

  - ``every burst gives one complete record``
  - ``all 64 contexts busy at once``

* Test ``test-tb-neighbour-disable``: in the round where channel 6 is disabled during the confirmation windows, channel 5 also releases a confirmation one chirp early at 161 kHz (t_sync 11185 against 11716), which gives a truncated record with no LLRs beside the burst's complete record. The model gives the same two records without the disable, so the disable is not its cause.

  It fails this check:

  - ``boundary burst, neighbour disabled while confirming gives 2 records on channel 5 and 0 on channel 6 within 640 frames (expected 1 and 0)``

Targets not met
---------------

=====================================  =============================================  =====================================================================
Target                                 Figure                                         Where measured
=====================================  =============================================  =====================================================================
Detection >= 99 % at -12 dB            94.75 % over 2,000 preambles on the RTL        make test-acq-measure
Detection, chapter's reference         96.45 % over 2,000 preambles                   make acq-measure-full
Detection at ACQ_N = 1024              84.40 % over 2,000 preambles in the model      make acq-measure-model
Detection at -33 dB input level        73.20 % (512), 39.70 % (1024) in the model     make acq-measure-model ACQ_MEASURE_GAIN=-33
False alarms at -33 dB input level     8 (512), 371 (1024) in 10,016 windows, model   make acq-measure-model ACQ_MEASURE_GAIN=-33
Capacity, 64 contexts busy             26 of 64 at the peak, 47 with exact offsets    make test-tb-capacity
Coverage over make test                unit tests only, top-level tests left out      make coverage (see Not built yet)
=====================================  =============================================  =====================================================================

The split test of the half-chirp ambiguity is wider at ACQ_N = 1024 than at the other sizes (acquisition chapter, Offset and ambiguity), and the figure at ACQ_N = 512 does not depend on it. At ACQ_N = 1024 most misses are down-chirp starts one chirp from the truth (189), then preambles with no confirmation (69), ambiguity images (53) and one extra confirmation.

With the shadow marks of the release and the present confirmation power, make acq-measure-full gives 96.45 %, as it did without them, and make acq-measure-model at ACQ_N = 1024 gives 84.40 % against 84.90 % without them, with 8 more ambiguity images among its misses.

The input level of test-acq-measure puts the noise at 1,126 per rail in a channel. The top-level scenes put it at 24.6 per rail, 33 dB lower, and make acq-measure-model with ACQ_MEASURE_GAIN=-33 scales the bursts and the noise of its scene to that level (ACQ_MEASURE_N=512 for the figures at ACQ_N = 512). At that level the rounding of the acquisition FFT leaves a steady peak near bin 0 of both spectra, which gives the false alarms (design review case 58). Most misses there are preambles with no confirmation (392 of 536 at ACQ_N = 512). There the rounding in the FFT adds 1.5 dB to the noise of a bin, and mu truncates a mean bin power of about 3.5 to 3, so cells of noise and the peak near bin 0 pass ACQ_PRE_THRESH in the crossing window. Of the 341 among them that are detected at the level of test-acq-measure, 247 cross onto one of those cells instead of their down line and fail the confirmation test (design review case 61). The specification states no input level at which the detection and false-alarm targets must hold, and no test measures detection or false alarms at another level than that of test-acq-measure.

The table gives the detection at ACQ_N = 512 against the input level g, each row from make acq-measure-model ACQ_MEASURE_N=512 ACQ_MEASURE_GAIN=<g> over 2,000 preambles at -12 dB SNR and 10,016 noise-only windows. The detection stays within a point of its value at the level of test-acq-measure down to -20 dB, loses 2.4 points at -27 dB and falls steeply below that.

=========  ===================  ==========  ============
g (dB)     Noise per rail       Detection   False alarms
=========  ===================  ==========  ============
0          1,126                94.75 %     0
-10        356.1                94.45 %     0
-20        112.6                93.85 %     0
-27        50.3                 92.35 %     0
-30        35.6                 88.35 %     0
-33        25.2                 73.20 %     8
=========  ===================  ==========  ============

Acquisition has had two rounds of rework against the detection target. The misses lie in locating the down-chirps and in confirmation, not in up-chirp detection, because an ideal floating-point detector on the same trials (dv/pymodel/plk_acq_float.py) detects every preamble.

Not built yet
-------------

* Coverage: make coverage merges the data of the unit tests and the formal simulation that make test leaves, 99.9 % of lines and 99.9 % of branches of rtl/ on the last complete run. The top-level tests, test-chain-ber, test-chain-ber-seed and test-acq-measure build without coverage, because coverage slowed a top-level scene 3.2 times, so the requirement of coverage over the whole of make test is not met. plk_top_chk and plk_rst_sync are not measured (doc/coverage.rst).
* The acquisition hold and the sample ring were not brought back to max(2 x ACQ_N, 1024) frames. Acquisition still holds confirmations up to CHIRP_N / 2 + 3 x ACQ_N / 4 + 64 frames after t_sync, and the ring stays at max(4 x ACQ_N, 2048) frames, because an image half a chirp early can only lose while the real burst is held beside it (acquisition chapter).
* make ci at 2 jobs may not stay within 100 minutes on every host. On the AMD EPYC host of the README figure, .ci/run took 54 min 35 s at 2 jobs, and test-tb-reconfig took 878 s and 1,502 s of CPU there. On an 8-core host of 2.0 GHz Xeon processors, with .ci/run pinned to 2 cores and a layout run on 3 other cores, test-tb-reconfig alone took 2,165 s and 4,116 s of CPU, and that run was stopped after 54 minutes with 9 of its jobs done. If every job slows down in the same proportion, a 2-job run on that host takes about 2 hours. This is an estimate, not a measurement. make ci has not been timed at 8 jobs on an idle host since the unit testbenches moved to -O1 and ccache.
* make pnr has not finished. Of its 19 jobs, 17 have routed layouts with the present settings, and all 17 pass. plk_chz_ring failed at global routing with the platform's layer adjustment, and its job now holds back less of each layer. With that, its third layout left -182.8 ps of setup slack after global routing on the chip enable of a register-file macro. A register on that enable closer to the macros is the likely fix, and it has not been tried. plk_acq_cand misses after two layouts: the detailed router of its 83,910 cells needs more memory than the machine's 24 GB. It was killed at 23.7 GB, and with 16 GB of swap space it ended its first pass with 14,582 violations at about 37 GB. Its best figure is -4.8 ps of setup slack at the WC corner after global routing, on the path from the sweep_grid input to cmp_a, which the present RTL starts at a register. It needs a smaller job, such as its submodules and entry table laid out on their own, or a machine with more memory, and neither has been tried. plk_acq_release passes with +127.7 ps of recovery slack at the WC corner, the thinnest margin of the layouts, through 13 buffers between rst_n and the clear pin on its worst path.
* Three layout jobs are above 40,000 cells on their own (plk_acq_fft-fast, plk_acq_cand and plk_pil_est), and the logic that plk_chz, plk_acq and plk_pil hold around their submodules has no layout job.
* make gl-test has no result. The burst test of seed 21 takes 3,697,173 cycles, and on the fast netlist of commit 0b7f47c its model ran at 300 to 650 cycles per second on the shared machine, depending on its load, so a run needs 1.5 to 3.5 hours. It was stopped after 1,000,000 cycles with its input on the same count as the RTL run. The model enters its NBA region five times in every clock cycle, which is the first lead towards a shorter run. make gl-reset passes on the same netlist.
* Acquisition has two candidate entries per channel, which cannot hold the four or more preambles a channel sees at full load. A copy of the chapter's reference with four entries confirmed 49 of 64 bursts of a full-load probe, against 32 with two, but the change to plk_acq, its model and its release order was not made. The confirmation by hypothesis test with targeted windows that the acquisition architecture now calls for is not built.

Weaknesses
----------

* Two real bursts on neighbouring channels whose absolute frequencies are 320 kHz apart within 64 frames of t_sync, or 160 kHz apart with t_sync half a chirp apart, are both released only when the metric is at least 1024 and their powers are within a factor of 1.5. Otherwise one is dropped and counted as a duplicate (design review cases 18, 27 and 32).
* A balanced burst whose other offset lies half a chirp and 160 kHz from a burst of a neighbouring channel is its image by the release rules. A balanced confirmation carries about half the power of an unsplit one at the same SNR, so a real balanced burst near +/-150 kHz beside a centred burst on the next channel half a chirp away can lose on power (design review case 54, test-acq-release-review). In the model, 13 of 40 such placements at ACQ_N = 512 and 16 of 40 at 1024 lose a burst that the release rules without the other offsets in the image tests kept.
* An entry that loses to a neighbour on power as a 320 kHz image, as in design review case 18, is shadowed, so its own alias on its other side is released as a confirmation of no burst (design review case 53, test-acq-release-review).
* The shadow marks are made in two rounds. In a chain of five or more held entries in which each beats the next as an image, the fifth is suppressed although the entry that beats it is itself suppressed. An entry that loses to a neighbour in the same-burst test is not marked, so a balanced entry that matched the neighbour only through its other offset can still suppress another entry as an image of the offset it kept (design review case 56).
* The pair scene of test-tb-acq-pair-image-1024 gives 13 records of no burst on channels without bursts, with t_sync near multiples of 512 frames (4096, 4608, 5120, 6656, 7168 and 7680) and offsets near 0 Hz, some at epoch 0 with the config-crossed flag. The scenes of test-tb-acq-pairs also give records of no burst on quiet channels beside a pair (channel 16 at -56,686 Hz with seed 5, and five records with seed 4 at ACQ_N = 1024). The RTL agrees with the model in both, and the tests check only the channel between the two bursts of a pair. The records near 0 Hz come from noise alone. The acquisition FFT rounds every halving up, and at the noise level of these scenes (24.6 per rail in a channel, 33 dB below that of test-acq-measure) the rounding leaves a steady peak near bin 0 of both spectra, which opens, detects and confirms entries on quiet channels (design review case 58). In the model, zero-mean Gaussian noise at that level gives 217 such confirmations in 6,240 windows at ACQ_N = 1024, far above the false-alarm target. The records at epoch 0 have t_sync at most 5,120, so the preamble's first frame (t_sync - 5,120) lies at or before frame 0, ahead of the commit at frame 2 and of the first coefficient swap, which sets the config-crossed flag. With both seeds, channel 16 pairs the up line of channel 17's burst with the down line of channel 15's burst, which reaches its down-chirps first, 117 frames earlier with seed 5 and 80 with seed 4 (design review case 59). With seed 4, channels 20, 30 and 31 hold an entry that the peak near bin 0 opened until the down line of a burst crosses it, and channel 12 confirms a half-chirp image of the alias of channel 11's burst, 480 kHz from the burst (design review case 60).
* The scene of test-tb-acq-pairs-ch16-1024 gives three records of no burst, truncated for want of a sync word, on channel 0 (t_sync 6958.1, -59,019 Hz), channel 14 (t_sync 9975.1, -152,972 Hz) and channel 13 (t_sync 13787.2, -22,491 Hz), and the scene of test-tb-acq-late-phase-wide gives two after its bursts, on channel 27 (t_sync 10252.0, +7,521 Hz) and channel 18 (t_sync 10752.5, -41 Hz). The RTL agrees with the model in all of them, and the tests check the bursts and the channel between the two bursts of a pair only. The record of channel 18 lies near 0 Hz and a multiple of 512 frames, as those of design review case 58 do. The others were not traced.
* Design review cases 23 to 30 and 32, found by a review of the acquisition rules changed for full load, are open. Each is in the review table with its failing case and the fix it needs. Cases 33, 34, 35 and 37, found by a review of the revised acquisition plan, and cases 38 to 40, found by a review of the confirmation on aligned windows that replaced it, are open because that confirmation is not built. test-acq-review-cases shows cases 37, 38 and 40 on plk_acq. Cases 42 and 44 to 47, found by a review of the present candidate, split and crossing rules in the chapter's reference, are open, and cases 43 and 48 of that review are mended. Case 49, found by a review of the rules that mend them, is open: the limit on the split shift loses about 1 in 120 weak bursts at ACQ_N = 1024 whose start phase lies between N/4 and 5N/16, which the rules before it confirmed right. In that reference, case 42 loses 3 of 3,000 strong bursts at ACQ_N = 1024 (no confirmation), case 46 loses most -12 dB bursts that follow a -12 dB lone chirp on their bin by three to four chirps at ACQ_N = 512, and case 47 gives a confirmation of no burst in 5 of 80 pairs of bursts on one channel at ACQ_N = 512. Their fixes have not been built.
* Disabling a channel frees its unconfirmed acquisition entries. When the channel has not yet confirmed its strong burst, the images of that burst in the neighbours can be released as records, and a neighbour's balanced confirmation can be released 320 kHz off (design review cases 21 and 30). A confirmation that the channel holds at the disable is passed on and suppresses them, and a disabled channel keeps its last release.
* A held confirmation that a disable passes on wins against the copy that an enabled neighbour holds of the same burst when it lies nearer its own channel centre. The burst then gives an aborted record, although the neighbour could have given a complete one.
* The formal harness of plk_ctx holds acq_conf_disabled low and every channel enable high, so a confirmation that starts aborted at a kept disable frame is checked by test-ctx, not by the proofs. Its end frame and its CLOSE follow the same paths as a disable in the cycle of a confirmation, which the proofs cover.
* A strong burst alone on its channel can also get a second confirmation from an entry that noise opened more than 8 bins from its line before the preamble. The skirt of the preamble's first windows detects that entry, which then lives until the burst's down-chirps cross it, so it is confirmed on the burst's down sums at its own up bin, one to one and a half chirps early and far off in frequency (design review case 47). make acq-strong-model places 2,000 bursts of 10 to 20 dB per configuration, each within 45 kHz of its channel centre with quiet neighbours and t_sync between frames 9,000 and 12,000 after noise alone, and runs them through the filter bank and acquisition of the reference model. At ACQ_N = 1024 every burst is right at 16 channels with either prototype design and at 32 channels with design 0. At 32 channels with design 1 one burst is confirmed right but also gets such a second confirmation, 763 frames early and 162 kHz low (channel 13 of scene seed 100093, +32,798.1 Hz, t_sync 9,151.82, 19.6 dB, s0 = 447.8 frames). The same happens at 16 channels and ACQ_N = 1024 to 1 of 640 bursts that start 0.70 to 0.80 and 0.93 to 1.0 chirp into the reference period, in a run outside make test (+6,691.1 Hz, t_sync 14,818.17, s0 = 482.2 frames, a second confirmation one chirp early at +2,946.9 Hz).
* Strong bursts alone on their channels give confirmations of no burst at every ACQ_N, NUM_CH and prototype design, 101 to 160 per 2,000 bursts in make acq-strong-model (1,492 over its 12 configurations). Of those, 94 % lie on a neighbour within 1.5 chirps of a burst's t_sync, and 92 % lie on the burst's chirp line, shifted in time and frequency by 625 Hz per frame modulo 320 kHz. Each starts a context and gives a record of no burst. An example is channel 11 of scene seed 100000 at 32 channels, ACQ_N = 1024 and design 1, confirmed at t_sync 9,395.12 and -130,214.7 Hz, 256 frames before the 12.5 dB burst of channel 12 and 480 kHz below it.
* A balanced confirmation whose other offset matches a separate burst one chirp away is suppressed as its duplicate, so that burst is lost (design review cases 19 and 28).
* The 320 kHz ambiguity of a burst beyond +/-160 kHz whose preamble starts near mid-chirp is resolved only when a neighbour also confirms the burst.
* The scene of test-acq-phase runs in make test at ACQ_N = 1024 only. Put through the chapter's reference at ACQ_N = 256 (dv/unit/acq/acq_case.py with --acq-n 256), it loses the second bursts of channels 28 and 6: channel 28 confirms its burst one chirp early, and channel 6 confirms its burst 13 frames late and 8.7 kHz low, along the chirp's slope, with one more confirmation of no burst on channel 12. At ACQ_N = 512 every burst is right, but channel 10 gives a confirmation of no burst 70 frames before its second burst and 44 kHz above it. The ambiguity rule at these sizes is the balanced test, so neither comes from the split test.
* The pair scene of test-tb-acq-pairs-1024 with seed 1 (not the seed that make test runs) gives two complete records for one burst on channel 21 (-19,168 Hz, t_sync 7634.47), at t_sync 7640.8 and 7634.4. The RTL agrees with the model. This breaks the rule of one record per preamble in the same way as the burst of test-tb-full on channel 26.
* With seeds 2 and 3 the same scene gives a confirmation of no burst on a burst's own channel (channels 23 and 27), 770 to 1,090 frames before the burst, and about 3 % of the scenes of test-tb-acq-lone-random-default's kind at 32 channels and ACQ_N = 512 give one too. The RTL agrees with the model in both.
* In test-tb-full on the default build, 8 of the 64 bursts that fill the contexts get no record of their own. Mistaken confirmations up to 296 frames and 185 kHz away, along the chirp's slope of 625 Hz per frame, take their contexts, and one burst on channel 26 gives two complete records (t_sync 10676 and 10648). The model agrees with every record. The top-level tests match records by channel and t_sync within half a chirp. The lone burst on channel 28 that follows the rounds (-28,000 Hz, t_sync 16782) also gives a confirmation of no burst on channel 29 at t_sync 16254 and -18,000 Hz, 528 frames early along the same slope, which is dropped.
* The symbol buffer keeps the shadow phase of a data symbol to 2^-7 turn, so a symbol takes 39 bits, not 32, and the buffer holds 1,317,888 bits against the 1,081,344 of 32-bit symbols. It fills the 39-bit words of the same 18 macros that 32-bit symbols would take.
* plk_tim follows a symbol-clock drift of up to 2 x 10^-4 symbol per symbol (test-chain). Near 3 x 10^-3 the symbol grid can slip by a symbol.
* The sync word is missed when 4 of its 31 differential decisions are wrong: 1 of 1,470 bursts at Eb/N0 = 6.89 dB and 3 of 588 at 5.89 dB in a model run, none at 7.39 dB.
* The applied Doppler rate word stays inside +/-1 kHz/s at every symbol rate with pilot spacings of 32 and 128 (make test-chain-rate), but the smoothing that keeps its noise down makes it follow a burst's true rate slowly at high symbol rates and low SNR. Its error about the true rate is 224 to 780 Hz/s rms in make test-chain-rate, and in make test-tb-chain a short 80 ksym/s burst at 12 dB reports +991 Hz/s for a true -1000 Hz/s. The bits are right.
* Below the operating point the pilot-energy test of loss of lock ends more bursts falsely. The pilot chapter estimates about 1e-4 bad blocks per block at Eb/N0 = 5.89 dB with 8 pilots, and two bad blocks in a row end a burst. This rate was estimated, not measured by a make target.
* In a run of lost input samples with more than 16 frame ends, the frame ends after the 16th carry the 16th's arrival time (ingest chapter), so a preamble deep inside such a flood gets an early timestamp. The model follows the rule (make test-tb-flood).
* The progress proofs assume that m_axis_tready is high in one of every four cycles, and that no end or loss report names a free id while its START is presented or in the three cycles after an accepted token. No proof shows that plk_chz and plk_pil never send such a report. The window of chz_tok_ready that they also assume is proved for plk_chz_ring. Disables during allocation, repeated reports and reports for closed contexts are covered (doc/formal.rst).
* The token and CLOSE bounds of plk_ctx (509 and 540 cycles) are proved at 4 contexts only, and their proof takes the invariants of three other proofs of make test-formal as given, so make test-formal-progress alone does not establish them.
* The config-crossed and overrun flags follow the exact span only while at most four swaps or overruns fall between a preamble's first frame and its allocation. A reset of plk_ctx alone also clears the kept frames.
* A context is truncated on a ring overrun only when the input runs faster than its rated rate at 16 channels with more than about 50 running contexts, because the filter bank then writes a frame every 199 cycles (test-tb-ring-trunc).
* The whole block is timed only after floorplan (make synth), with no wires and no fanout buffering. Its worst paths, +665.3 ps in plk_pil (make synth) and +639.1 ps in plk_acq (make -C syn unit-acq), may not survive placement, which cost plk_in about 500 ps, and no layout job covers the logic of plk_pil and plk_acq around their submodules.
* plk_reg keeps its shadow, current and previous banks (6,144 bits) in flip-flops, 65,574 cells. A RAM with per-channel slot pointers would need the commit proof harness in dv/formal, which observes the banks as registers, to follow it.
* The write queue of plk_cpi is built to take a symbol write in every cycle, but in the block symbol writes come at least 4 cycles apart, so it never holds two writes and its logic for two or more is not exercised by any test (cover point c_queue_two, doc/coverage.rst).
* Two preambles on one channel of the fast build, 600 frames apart at +40 and +100 kHz from its centre and 9 dB, give a confirmation of the first only, in the RTL and in the model. Started together they also lose the second, and with the second at 12 dB only the second is confirmed. A first scene of test-tb-neighbour-full showed this. Its preambles are now 900 frames apart at +20 and +90 kHz, where both are confirmed.
