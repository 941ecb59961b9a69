Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan added cases 13 to 16, integration added case 17, a review of the changed acquisition, symbol-buffer, ingest, context and pilot chapters added cases 18 to 22, and a review of the acquisition rules changed for full load, with two bursts on every channel, added cases 23 to 32, a review of the revised acquisition plan, which confirms by a hypothesis test on targeted windows, added cases 33 to 37, a review of the confirmation on aligned windows that replaced it added cases 38 to 41, a review of the present candidate, split and crossing rules added cases 42 to 48, a review of the rules that mend cases 43 and 48 added case 49, scenes of pairs of strong bursts at the ports added cases 50 and 51, a review of the release rules that mend them added cases 52 to 56, strong bursts alone on their channels at random offsets and start phases added case 57, the records of no burst in the pair scenes at the ports added cases 58 to 60, and the preambles that the detection measurement loses at the input level of those scenes added case 61. The table keeps each failing case, its severity, the fix taken into the design and the test or run that covers it. The last column names make targets, and its status is kept current in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A channel is disabled while the carrier interpolator still reads out a long segment of its context. The close overtakes the readout, the record is sent and the id freed, and the remaining LLRs land in the next burst that takes the id.
     - high
     - Every stage forwards a context's close only after that context's earlier output, and plk_cpi holds the close until its readout for the context is empty.
     - test-chain (close during a long readout, id reused at once), test-tb-review
   * - 2
     - The end of the payload was decided at the end of the chain, so the last frame, the LLR count of an aborted record and the flags depended on readout contention and backlog.
     - medium
     - Every burst ends at a defined frame (termination table). A record holds exactly the segments closed by the end frame.
     - test-tb-review (same traffic at two output loads gives identical records)
   * - 3
     - The snapshot was taken at confirmation, so a commit that landed after the preamble but before the confirmation changed a burst already on air.
     - high
     - Commits are stamped with a frame. The snapshot is chosen by the preamble's first frame from the current and previous banks, and a further commit is refused while the last one is younger than the preamble plus the confirmation latency.
     - test-reg (snapshot selection, same-cycle commit and lookup, refusal), test-tb-commit
   * - 4
     - A channel is disabled between allocation and the first data token. The close is the context's first token, so every stage and the output use the previous occupant's rows.
     - high
     - A start token carrying the snapshot is issued at allocation and initializes every stage's row and the record header.
     - test-ctx (close before the first data token), test-tb-review
   * - 5
     - One latest-swap register lost the flag when a second swap followed within a lagging context's backlog, and overrun was flagged on contexts that never read the zeroed frame.
     - medium
     - Each ring frame carries an 8-bit swap count and overrun count. plk_ctx compares the latest swap and overrun frames with the preamble's first frame at allocation and the frame tags afterwards, bounded by the end frame.
     - test-ctx (two swaps three frames apart, overrun inside and just after a burst), test-tb-review
   * - 6
     - A burst 150 kHz below channel 0 is also seen by channel 31. The absolute frequencies differ by the whole input band, so both confirmations are released.
     - medium
     - Duplicate frequencies are compared modulo NUM_CH x 320 kHz.
     - test-acq-512 and test-acq-ch16 (edge bursts on channels 31 and 0, 15 and 16, and 15 and 0 at 16 channels), test-tb-acq-edge (bursts across the wrap between channel 15 and channel 0 at the top level)
   * - 7
     - The up and down peaks give the offset only modulo 320 kHz. A burst 170 kHz above channel 5 is reported by channel 5 as 150 kHz below it and escapes deduplication, and ghosts of centred bursts appear in neighbours.
     - high
     - The ambiguity is resolved before deduplication, and each channel releases only offsets within its ownership range.
     - test-acq-512, test-acq-1024 and test-model-review (bursts at +/-150, +/-160 and +/-170 kHz, centred bursts at high SNR), test-tb-acq-edge and test-tb-acq-edge-default (one record each at the top level). test-acq-strong still fails on a burst at -475 kHz, as listed in the known issues
   * - 8
     - A sweep read every window twice from the single-port ring, more reads per frame than the port has cycles.
     - medium
     - Each window is read once into a double-buffered window buffer that feeds both dechirps. The peak port load is 422 of 520 cycles per frame.
     - test-chz (worst-case port occupancy with the slot assertion on), test-tb-capacity (ring backlog at full load)
   * - 9
     - plk_rot could not hold a context at the update frame, so during catch-up an update arrived after its frame and soft bits depended on load.
     - medium
     - The stages from plk_rot to plk_pil are stall-free with fixed latency, and the update lag LAMBDA is long enough at the highest per-context token rate. A bound checker asserts arrival in time.
     - test-chain (catch-up of a 160 ksym/s, PS 32 burst with a pilot block inside the backlog)
   * - 10
     - The chirp length followed ACQ_N, so the 256 and 1024 builds could not detect a compliant preamble.
     - high
     - CHIRP_N is 512 in every build. ACQ_N sets only the window and FFT size.
     - test-acq-256, test-acq-512 and test-acq-1024 (the one waveform at each ACQ_N, RTL equal to the model)
   * - 11
     - Acquisition leaves up to 0.25 bin of offset, but pilot phases at 20 ksym/s with 16 pilots every 256 symbols can be unwrapped only below 37 Hz.
     - high
     - Each segment's frequency is estimated from its squared symbols to choose the 2 pi branch, and segment 0 is corrected from the sync word and pilot block 0.
     - test-chain (residual offsets over the full 0.25-bin range and a directed case at the edge)
   * - 12
     - At 20 ksym/s with PS 512 and 1 kHz/s the second difference of the pilot phase is 4.4 rad, so the rate cannot be taken from pilot phases.
     - medium
     - The per-segment frequency estimate also gives the rate.
     - test-chain (20 ksym/s, PS 512, +/-1 kHz/s)
   * - 13
     - Frame stamps are compared wrap-safe over 2^31 frames, which is 56 minutes. A channel committed once and left running later sees its commit frame as lying after every new preamble, takes the previous bank and refuses the repairing commit, and old swap and overrun frames flag clean records.
     - high
     - Every stored commit, swap and overrun frame has a valid bit that clears once the stamp is older than HOLD_FRAMES (preamble plus the longest confirmation latency). A clear stamp selects the current bank, allows commits and sets no flag.
     - test-reg (commit frame aged past 2^31 frames by driving the frame index), test-ctx (swap and overrun frames likewise)
   * - 14
     - plk_rot applies a pilot-block update at f_k + LAMBDA, well after the block's centre, so the phase bends inside the next segment. Interpolating smoothly between pilot phases leaves about 70 degrees of error near its start at 20 ksym/s with a 0.25-bin residual.
     - high
     - plk_pil passes the frame and size of each update to plk_cpi, which removes the known bend before interpolating and restores it in the correction.
     - test-chain (20 ksym/s, 16 pilots, 256 data symbols, 0.25-bin residual)
   * - 15
     - When chirp boundaries fall halfway through a window, the split peaks are equal and the offset is ambiguous by 160 kHz, paired with half a chirp in t_sync. Resolving only 320 kHz gives a t_sync 256 frames off and a truncated record.
     - high
     - The ambiguity is stated as 160 kHz paired with half a chirp. Every candidate is tested against the power ratio and time position of the split peaks before the offset or t_sync is used.
     - test-acq-1024 (review scene with bursts at several phases of the window grid), test-acq-split (equal split peaks at ACQ_N = 1024), test-acq-phase (strong preambles 0.35 to 0.45 and 0.55 to 0.65 chirp into the reference period at ACQ_N = 1024)
   * - 16
     - A confirmation must carry the timestamp of t_sync's frame, which may not have entered the ring yet, and a burst aborted before that frame had no defined timestamp.
     - medium
     - plk_ctx reads the frame tag when it issues the data token of t_sync's frame and passes the timestamp with the close. A burst that ends earlier reports timestamp 0 with the ts_valid flag clear.
     - test-ctx (timestamp capture, abort before t_sync), test-tb-review

   * - 17
     - Acquisition holds a confirmation until its images in neighbouring channels can be compared, up to CHIRP_N / 2 + 7 x ACQ_N / 4 + 63 frames after t_sync (1,216 at the default build). With a ring of max(2 x ACQ_N, 1024) frames the first data frame of a 20 ksym/s burst, 256 frames before t_sync, has always left the ring when the burst is allocated, and the commit hold and stamp ageing of preamble plus ACQ_N frames end before the latest snapshot lookup.
     - high
     - The ring holds max(4 x ACQ_N, 2048) frames, and HOLD_FRAMES is 11 x CHIRP_N + 2 x ACQ_N, which covers the preamble and the longest release delay.
     - test-tb-burst-default (a default-build burst that the shallower ring truncated at allocation), test-tb-review (crossed flag of a burst whose swap lies just after the preamble's first frame), test-reg (hold end at the new figure)

   * - 18
     - Two real bursts on neighbouring channels, each 10 kHz above its channel centre, have t_sync 20 frames apart. The 320 kHz image relation at equal t_sync matches them, the one with the smaller up power is suppressed and counted as a duplicate, and it gets no record. Bursts 160 kHz apart with t_sync half a chirp apart are lost in the same way.
     - high
     - Partly fixed. When the tested confirmation's metric is at least 1024, a neighbour wins as an image only with 2 P_b >= 3 P_a and P_b > P_a. Below that metric the larger power still wins, so at -12 dB one of the two is still suppressed (case 27).
     - test-acq-busy (one t_sync and half-chirp rounds), test-tb-capacity (aligned scene), test-acq-measure, listed in the known issues
   * - 19
     - A balanced confirmation on channel 5 at +150 kHz and a separate burst on channel 4 at +150 kHz one chirp later. The balanced-offset rule releases channel 5's burst at -170 kHz, which is the other burst's frequency, and channel 5's burst is lost.
     - medium
     - Partly fixed. The other offset is taken only inside the channel's own range, and it now takes part in the same-burst test, so the burst is suppressed as a duplicate instead of being moved onto the other burst's frequency. It is still lost (case 28).
     - None yet, listed in the known issues
   * - 20
     - One burst at channel 5 plus 170 kHz. Channel 5 sees balanced peaks and keeps -150 kHz, and channel 6 confirms the burst correctly but one chirp early. No relation links the two, so both are released and one burst gives two records.
     - high
     - The owned other offset of a balanced confirmation is a second hypothesis in the same-burst test against held entries and last releases, one chirp apart included, and the released offset is kept as the last release. A variant with the owner one chirp off remains (case 28).
     - None yet (no directed scene), listed in the known issues
   * - 21
     - Channel 5 is disabled in the middle of a centred 20 dB preamble. Its entries and its last release are cleared, so the half-chirp images on channels 4 and 6 are released as truncated records. A disable after the release gives the burst a second record.
     - medium
     - None yet. A disabled channel should keep acquiring to suppress its neighbours' images, without releasing its own entries. Under the new release rules a disable of the neighbour also lets a balanced confirmation be released 320 kHz off (case 30).
     - None yet, listed in the known issues
   * - 22
     - The last sample of a frame is lost while all FIFO entries are full and no earlier zero is pending. The ingest chapter gives the frame the arrival time of the next pending sample, while the interface chapter gives the lost sample's own arrival time.
     - low
     - Both chapters now give the lost sample's own arrival time, kept in a queue of 16 pending frame-end times. Beyond 16 pending frame ends, and until no zero is pending, a frame end takes the arrival time of the newest sample that became pending before its zero is written.
     - test-in (pending frame ends, queue spills), test-tb-review (overrun scene)
   * - 23
     - Two bursts in one channel at -80 and +80 kHz reach their down-chirps in one window. Both entries take the window's single down peak, so one burst's up peak is paired with the other's down peak and it is confirmed near 0 kHz with t_sync 128 frames off. With the fix below, an error of -80 frames in the crossing estimate Rc still makes each entry take the other burst's down peak, and a burst's own down peak can fail the test against the strongest down cell.
     - high
     - Partly fixed. The down scan keeps the peaks of 16 groups of bins, and the crossing takes the strong group peak nearest the bin predicted from Rc. The down bin should not depend on Rc alone, for example by keeping sums for the two best down candidates and taking the one whose split agrees with the up peaks.
     - test-acq-busy (same t_sync and aligned rounds), listed in the known issues
   * - 24
     - Two overlapping preambles in one channel, 1 dB apart, or of equal power with the weaker starting 100 frames later. A free entry opens only on the single largest up peak, so the weaker burst never gets an entry and is lost. At full load a channel sees its own two preambles and its neighbours' through the transition band, more than its two entries can hold.
     - high
     - None yet. A free entry should open on the largest up cell more than 8 bins from every busy entry, and a channel needs about four entries (a reference run with four entries confirmed 49 of 64 bursts of a full-load probe, against 32 with two).
     - test-acq-busy, test-tb-capacity, listed in the known issues
   * - 25
     - An image of a 14 dB neighbour burst lies beside a weak burst at +40 kHz. At -12 dB the weak burst is never opened, and at -6 dB it takes its down bin from the image and is released at 59.8 kHz instead of 40 kHz. Worked with an assumed channel filter, because the chapter gives none.
     - high
     - None yet. The fix of case 24, with down-bin candidates judged against the entry's own level rather than the strongest down cell.
     - None yet, listed in the known issues
   * - 26
     - A burst at channel 5 plus 170 kHz with its preamble starting at mid-window gives a ghost on channel 5 at +9.8 kHz half a chirp early, whose power is within the image margin of the real confirmation, so two records result. At exactly +160 kHz both channels confirm at their own centres and the burst is lost. Worked with an assumed channel filter.
     - high
     - None yet. The chapter should state the channel filter response it relies on, and a relation for neighbours 320 kHz and one chirp apart, or a second hypothesis 160 kHz and half a chirp away, is needed.
     - test-acq-strong (partly), listed in the known issues
   * - 27
     - Real bursts on channel 4 at +80 kHz and channel 5 at -80 kHz, half a chirp apart. At -12 dB, where the metric stays below 1024, one of them is always suppressed as an image. Above that metric the weaker is suppressed once the powers differ by 1.76 dB. The same holds for bursts 320 kHz apart at the same t_sync.
     - medium
     - None yet. One image margin at every metric, derived from the filter's image rejection, applied to the last release too.
     - test-acq-busy (half-chirp rounds), listed in the known issues
   * - 28
     - A balanced burst at channel 5 plus 150 kHz loses to a real burst at channel 4 plus 150 kHz through its other offset and is suppressed (case 19 under the new rules). When the owner's confirmation is the one a chirp off, it wins on offset and its wrong t_sync is released (case 20 variant).
     - medium
     - None yet. A match on the other offset should be accepted only when the balanced entry's power is not larger, and for a one-chirp match the t_sync of the stronger confirmation kept.
     - None yet, listed in the known issues
   * - 29
     - Channel 5 releases two bursts in one sweep but keeps only one last release. The image of the other burst on channel 6, half a chirp late, is then released as a second record for it. Worked with an assumed channel filter.
     - medium
     - None yet. Each channel should keep every release of the sweeps that an image can still follow, and the chapter must say which release is kept.
     - None yet, listed in the known issues
   * - 30
     - Channel 6 is disabled after confirming a burst at channel 5 plus 170 kHz. Channel 5's balanced confirmation loses its evidence for the other offset and is released at -150 kHz, a ghost 320 kHz from the burst.
     - medium
     - None yet. The fix of case 21, in which a disabled channel keeps acquiring for suppression only.
     - None yet, listed in the known issues
   * - 31
     - The reset paragraph of the ingest chapter did not name the new queue of pending frame-end times and its overflow state.
     - low
     - The reset paragraph names them.
     - test-in (reset during pending zeros)
   * - 32
     - A burst with balanced peaks has less power than its own half-chirp image in the neighbour (0.78 M against 1.22 M in a probe), so the image wins the image test and the burst is released at the image's offset and t_sync.
     - high
     - None yet.
     - None yet, listed in the known issues
   * - 33
     - 64 preambles start together at -12 dB near channel edges. 128 entries, each wanting windows one chirp before and after its chirp count, all due in the same 512 frames, exceed the 80 targeted windows a grid step can serve, so windows are overwritten unread. A lone burst's window one chirp before its count is overwritten before the up-chirps are seen to end.
     - high
     - In the plan, the chirp count is scored from grid-window powers that each entry keeps, targeted windows serve only the pairing, one per pairing through both references, earliest deadline first, and the ring is sized from the worst-case queue. Not built yet, because plk_acq still confirms on the crossing window.
     - None yet, listed in the known issues
   * - 34
     - A 20 ksym/s burst's first data token is at t_sync - 256 frames, but a targeted window ending at t_sync + 768, the FFT pass and the neighbour hold come after that frame has left a 1,024-frame ring, so every such burst is truncated at its first frame.
     - high
     - In the plan, the release latency is stated, RING_DEPTH follows from it, and the start backlog and the commit rule use the same bound. Not built yet. The present ring of max(4 ACQ_N, 2048) frames holds the present hold.
     - test-tb-ring-trunc for the present rules, listed in the known issues
   * - 35
     - A burst whose start lies near a chirp boundary has no split tone. Both pairings give the same start and offset, score alike, and the runner-up margin frees the entry.
     - high
     - In the plan, hypotheses whose t_sync and down bin agree within the error of the start are one outcome, at both fixed points (near 0 and near half a chirp), and the margin is taken between outcomes. Not built yet.
     - None yet, listed in the known issues
   * - 36
     - A burst seen by channels c and c + 1 is confirmed on c while the tests of c + 1 are pending, and c + 1 is disabled. The confirmation of c waits for c + 1 forever, and after four such events c detects nothing.
     - high
     - In the plan, the hold ends at a frame deadline after t_sync, and a disabled neighbour or one that could not open an entry counts as finished. The present release holds a confirmation to a fixed frame after t_sync and never waits on a neighbour's state, so the case does not arise in the present RTL.
     - test-acq-ch16 (disables during a preamble and while a confirmation is held), test-tb-neighbour-disable, test-tb-neighbour-full
   * - 37
     - Two bursts in one channel 80 frames and 50 kHz apart share a folded up bin, feed one entry, and both hypotheses score, so the margin frees the entry and both are lost.
     - medium
     - In the plan, an entry confirms once for each distinct down peak that passes, and the margin applies only among outcomes that explain the same down peak. Not built yet.
     - test-acq-review-cases (32 such pairs at 14 dB and -12 dB): no pair gives both bursts, and at 14 dB every pair gives exactly one. Listed in the known issues
   * - 38
     - A burst near a channel edge, whose chirps the channel filter passes only in part, looks sample for sample like the passed half of a burst half a chirp and 160 kHz away. Grid and strip score the two alike, so the two channels may each release a different wrong answer, 320 kHz apart, and the burst gives zero or two records.
     - high
     - In the plan, the chapter states the prototype response that acquisition assumes. Near an edge the alias joins the hypothesis set, and the score counts only the half-windows that the filter passes. Not built yet.
     - test-acq-review-cases (64 bursts at -12 dB, +/-150 to +/-200 kHz from a centre, start phases 0, 128, 256 and 384): 63 right. A burst 200 kHz above the centre of channel 24 is confirmed by its owner, channel 25, and by channel 24 at its 320 kHz alias, which wins on power and is released. Listed in the known issues
   * - 39
     - The ridge along which a burst's up cells stay on its up tone while its down cells slide over noise scores about half the full peak. With one confirmation for each passing peak and a threshold low enough for 99 % detection, it passes for a few percent of bursts at -6 dB and gives a second confirmation up to 80 kHz and a quarter chirp off in the same channel.
     - high
     - In the plan, peaks are taken one at a time. A confirmed burst's up, down and split cells are removed from every strip window before the strip is scored again, and a further peak must pass with its up part and its down part each above half the threshold. Not built yet.
     - test-acq-measure and test-acq-busy count confirmations of no burst, listed in the known issues
   * - 40
     - Two bursts of one channel at one offset whose starts are 1,024 frames apart share every bin and feed one entry that sees ten up-chirps, so only one t_sync is tested. At 512 frames apart their two chirp counts score alike and the margin frees both.
     - high
     - In the plan, hypotheses come from both the start and the end of an up-power record that does not fit eight chirps, the margin applies only between hypotheses that explain the same tones, and confirmed cells are removed before the next peak. Not built yet.
     - test-acq-review-cases (32 pairs at -12 dB, 16 at each spacing): no pair gives both bursts, and four pairs 1,024 frames apart are confirmed once, one chirp from each t_sync. Listed in the known issues
   * - 41
     - A channel is disabled while one of its confirmations is held before release. The burst is lost with no record although its data has begun, against the rules that every confirmed preamble gives exactly one record and that a disable gives an aborted record.
     - medium
     - A disable frees only the channel's unconfirmed entries. The sweep that finds the channel disabled, or finds that it was disabled since the previous sweep, passes its held confirmations to plk_ctx ahead of the due ones, without a duplicate test and with acq_conf_disabled set, and they become the channel's last releases, which a disabled channel keeps. plk_ctx ends each as aborted at the channel's disable frame, or drops and counts it when no context is free.
     - test-acq-disable (channel 11 disabled while its confirmation is held, channel 7 disabled and enabled again between two sweeps while its confirmation is held, both passed on with the neighbours' copies suppressed), test-acq-reset-hold (unit reset while a confirmation is held), test-ctx (confirmations passed on by a disable and taken while disabled)., test-tb-held-disable (one aborted record at the top level, its context freed once)
   * - 42
     - A strong burst at ACQ_N = 1024 whose entry opened one bin off its peak (distance 1, so no re-centre) restarts in the middle of its up-chirps, because its peak passes the restart test against the entry's own thin sums. It reaches only n = 3 by the crossing and gets no confirmation (10 dB, s0 = 394, -44.25 kHz, 3 of 3,000 random 10 dB bursts in the chapter's reference).
     - high
     - Proposed: an OPEN entry also re-centres at distance 1 when the peak cell holds at least twice the entry's own cell, and for an entry within one bin of the peak the restart tests use the entry's own cell. In a copy of the chapter's reference this took ACQ_N = 1024 to 2,997 of 3,000 at 10 dB with detection at -12 dB unchanged. Not built yet.
     - None yet, listed in the known issues
   * - 43
     - An entry one bin off the line of a strong burst at ACQ_N = 1024 with s0 = 0.757 N sums biased halves, so the split test 4w >= t + 6(zu + zd) passes while the balanced test does not, and the burst is confirmed as its own ambiguity image, 256 frames early and 160 kHz off (10 dB, +16.16 kHz).
     - high
     - A shift that the wider split test alone asks for is made only if it puts s0 within 5N/16 to 11N/16 (acquisition chapter, Offset and ambiguity). The entry still lies one bin off, as case 42 describes.
     - test-acq-phase-late, test-tb-acq-late-phase-wide, make acq-strong-model
   * - 44
     - At ACQ_N = 1024 a crossing one window early reads the level at ku, two bins from where the single up run peaks, so a_cur is 4 and a 20 dB burst with s0 = 71 is confirmed one chirp early (1 of 4,096 grid cases).
     - low
     - Proposed: at L = 1 take Pu of the crossing and previous windows as the largest up cell within two bins of ku. Not built yet.
     - None yet, listed in the known issues
   * - 45
     - The limits on the level counts at L = 1 give Rc - R = -64 - s0 whenever they act, which picks the chirp before R for s0 above 192. At -12 dB a_cur reads 0 or an early crossing reads 6 for such s0, and the burst is confirmed one chirp early (3 of 300 weak bursts, against 11 gained by the limits).
     - medium
     - Proposed: choose R among its three candidates at resolve, once s0 is known. Not built yet.
     - None yet, listed in the known issues
   * - 46
     - A -12 dB lone chirp four chirps before a -12 dB burst on its bin at ACQ_N = 512 opens an entry whose age is renewed only by loud peaks. No -12 dB peak is loud, so the age runs out one window before the crossing and the burst is lost (8 of 100 right at four chirps, 67 of 100 at three).
     - medium
     - Proposed: renew the age on every passing peak near ku, with a separate bound on the life of an entry. Not built yet.
     - None yet, listed in the known issues
   * - 47
     - An entry that noise at the end of one burst opened and detected on two windows lives its full age, and the down peak of the next burst on the channel, more than 8 bins away, crosses it. It is confirmed on that burst's down sums with its own up evidence below noise, which gives a confirmation of no burst (5 of 80 pairs at ACQ_N = 512, 3 of 60 at 256).
     - medium
     - Proposed: a DETECTED entry crosses only when its mean up excess is at least the excess of the down cell, or the detection test is applied again in every window. Not built yet.
     - None yet, listed in the known issues
   * - 48
     - At ACQ_N = 1024 a strong burst with s0 near N - 15 is confirmed at its t_sync with its offset 300 to 600 Hz off, because the sum that sets the fine offset is small against noise (2 to 3 of 3,000 random bursts).
     - low
     - At ACQ_N = 1024 a window spans two chirps, and each tone fills two runs whose phases differ from those of one steady tone by e^(j pi s0). For s0 near N the runs fill the window and the two bins of a pair can be in phase, so X[b0] - X[b1] cancels. At L = 1 the phase sum also takes the products of the pair sums X[b0] + X[b1] and X[b2] + X[b3] (acquisition chapter, Fine offset).
     - test-acq-phase-late, test-tb-acq-late-phase-wide, make acq-strong-model
   * - 49
     - The limit on the split shift of case 43 also acts on a weak burst whose start phase lies between N/4 and 5N/16 at ACQ_N = 1024 when noise swaps its down halves and only the wider test passes. The burst is then confirmed half a chirp late and 160 kHz off, and its neighbour releases the 320 kHz alias. A -11 dB burst on channel 5 at +42,905 Hz with s0 = 158.4 frames (16 channels), which the rules before the limit confirmed right, is lost. About 1 extra loss in 120 bursts at start phases of 0.24 N to 0.32 N and -12 to -6 dB, in the chapter's reference and the model.
     - medium
     - Proposed: apply the limit only when the metric is at least 1024, or only when the down halves are clearly ordered. Not built yet.
     - None yet, listed in the known issues
   * - 50
     - 32 channels, ACQ_N = 512. Channel 13 carries a burst at +3,401 Hz (Es/N0 16.9 dB, t_sync 6516) and channel 15 one at +2,187 Hz, 15.8 frames later and 8 dB stronger. Channel 14 confirms the stronger burst half a chirp early with balanced peaks and keeps -157,813 Hz, the smaller of its offsets. Its other offset, +162,187 Hz, is the half-chirp image of channel 15's burst, but the image tests compared only the kept offsets, so channel 14 was released as a record of no burst and then suppressed channel 13's burst, which lies 160 kHz and 240 frames from the offset it kept. The same scene at ACQ_N = 1024 released channel 14 as well.
     - high
     - The image tests of the release and the test against a last release take the other offset of a balanced confirmation in the half-chirp relation (acquisition chapter, Release and duplicates).
     - test-tb-acq-pair-image, test-tb-acq-pair-image-1024, test-acq-shadow
   * - 51
     - 32 channels, ACQ_N = 512. Channel 17 carries a burst at -20,173 Hz and channel 19 one at -20,903 Hz, 18 frames later and 8 dB stronger. Channel 18 confirms channel 19's burst with balanced peaks at -20,902 Hz, 320 kHz from its true offset, which it does not own. Channel 17's entry is judged first, and the alias on channel 18, with 2.7 times its power, suppresses it as a 320 kHz image before the pass finds that the alias itself is an image of channel 19's burst. The same loss occurred at 16 channels with ACQ_N = 1024.
     - high
     - Before each pass the held entries that lose to the image rules are marked shadowed, and a shadowed entry wins no image test in the pass.
     - test-tb-acq-pairs, test-tb-acq-pairs-1024, test-tb-acq-pairs-ch16, test-tb-acq-pairs-ch16-1024, test-acq-alias
   * - 52
     - With marks made in one round, the weaker burst of case 51 is shadowed by the alias that beats it, so it no longer suppresses its own 320 kHz alias on the channel beyond it. 16 channels, ACQ_N = 512, bursts on channel 1 at -19,771 Hz (11 dB) and channel 3 at -20,689 Hz (21 dB): channels 2 and 0 confirm aliases, each entry beats the next on power, and channel 0 releases a record of no burst.
     - medium
     - The marks are made in two rounds, the second counting only entries left unmarked by the first, which decides a chain of up to four such entries as a pass in order of power would.
     - test-acq-alias, test-acq-shadow
   * - 53
     - Two real bursts on channels 4 and 5 at +10 kHz and one t_sync, 16.3 and 14 dB. The weaker loses as a 320 kHz image as in case 18, is shadowed, and its alias on channel 6, which it alone would have suppressed, is released as a record of no burst.
     - medium
     - None yet. It goes with the fix of cases 18 and 27.
     - test-acq-release-review, listed in the known issues
   * - 54
     - A balanced burst on channel 5 at +150 kHz (14 dB, s0 = N/2) has its other offset at -170 kHz, half a chirp and 160 kHz from a centred burst on channel 4 at -10 kHz. The two are images through the other offset, and the balanced confirmation carries about half the power of an unsplit one at the same SNR (1.77 M against 3.70 M at ACQ_N = 1024), so it loses, and its neighbour's copy is suppressed against it. In the model 13 of 40 such placements at ACQ_N = 512 and 16 of 40 at 1024 lose a burst that the rules before case 50 kept.
     - medium
     - None yet. A wider power margin for a win through the other offset lost 6 and 5 of 40 placements in the model, and no margin separates every such burst from the image of case 50.
     - test-acq-release-review, listed in the known issues
   * - 55
     - With the other offsets in the 320 kHz relation too, a balanced burst at channel 5 +150 kHz (14 dB) and a 17.5 dB burst 640 kHz below it, 60 frames later, are related through the other offset of the balanced burst, and the copy of the stronger burst on channel 4, which loses to channel 3 in the same-burst test and is not marked, suppresses the balanced burst on power.
     - medium
     - The other offsets take part only in the half-chirp relation, because their 320 kHz images are the offset itself or lie 640 kHz from it.
     - test-acq-release-review
   * - 56
     - The marking rule for a last release read "not the same burst as a hypothesis", which admits the readings any and some, and the last-release test named releases of an earlier sweep, while the releases of the pass over disabled channels serve the due pass of the same sweep. An entry that loses in the same-burst test only through its other offset is not marked and can still suppress another entry as an image of the offset it kept.
     - low
     - The chapter says "the same burst as no hypothesis" and "in an earlier pass". Entries that lose in the same-burst test stay unmarked, because such a copy of a burst is the only entry next to the images of that burst on the channel beyond it.
     - Wording of the acquisition chapter. The unmarked case is listed in the known issues
   * - 57
     - A strong burst alone on its channel loses to a neighbour's view of it. 32 channels, ACQ_N = 512: channel 24 carries a 14 dB burst at +42,233 Hz, and channel 25 sees it at -277.8 kHz, which it does not own, and confirms it with balanced peaks at the alias +41,237 Hz. The two are 320 kHz images, and channel 25 wins on power, so channel 25 gives a record 320 kHz from the burst and the burst has none. 16 channels, ACQ_N = 256: channel 2 confirms a half-chirp image of a 12 dB burst on channel 1 with more than 1.5 times its power. P was summed at the entry's fixed bin ku over the up windows, so an entry one bin off its peak, or a neighbour between two bursts whose tones fall into one folded cell, which sums the up power of both, decided the image test wrongly. In the model 3 of 12,480 strong lone bursts at ACQ_N = 256 were lost this way.
     - high
     - P is the smaller of the up and down powers, each taken over the best pair of neighbouring folded bins of the four around the peak (acquisition chapter, Metric and power). In the model no lone burst of 28,000 and no real burst of 3,000 neighbouring pairs was lost with it.
     - test-tb-acq-lone-random, test-tb-acq-lone-random-default
   * - 58
     - Noise alone at the level of the top-level scenes, sigma 200 per rail at the input and 24.6 per rail in a channel, 32 channels, ACQ_N = 1024. The FFT output is the DFT divided by M, so the noise of one bin is only about 0.8 LSB per rail, and every butterfly halves with (s + 1) >> 1, which rounds half up. The rounding leaves the same offset in every window, largest near bin 0 and alike in the up and down spectra. On the quiet channels of test-tb-acq-pair-image-1024 the cell of folded bin 0 reads 14 times mu at the median and 8.5 to 20.5 times between the tenth and ninetieth percentiles, against 4 for noise, and mu is truncated to 2 from a mean bin power of 2.2. An entry opens on that cell, detects after three windows, crosses when the down cell of the same bins is the larger (L = 1 has no level gate) and confirms on one window. U and D lie on the same bins and S sums equal values one chirp apart, so s0 is near 0, t_sync lies a few frames at most from a multiple of N and f_o lies near a multiple of 1.25 kHz. Unless a neighbour confirms its own such peak at the same t_sync, 320 kHz away, nothing relates the confirmation to another, so it is released. Zero-mean Gaussian samples at 24.6 per rail put straight into the model's acquisition give 217 confirmations in 6,240 windows at ACQ_N = 1024 and 2 in 12,480 at 512, every one with t_sync within 8 frames of a multiple of N, and none at either size at four times the amplitude. An entry opened this way that is still DETECTED when the down line of a burst arrives, on its own channel or through a transition band, crosses on that line as in case 47 and gives a record far from 0 Hz (channels 20, 30 and 31 with seed 4 of test-tb-acq-pairs-1024).
     - high
     - None yet. In a copy of the model, halving with round half to even left 43 confirmations at ACQ_N = 1024, none with t_sync near a multiple of N, because mu then truncates a mean bin power of about 1.6 to 1. Rounding mu to the nearest integer as well left 1. Either change alters the FFT and noise rules of the acquisition chapter, the model and the RTL.
     - test-tb-acq-pair-image-1024 (13 records of no burst), test-tb-acq-pairs-1024, make acq-measure-model ACQ_MEASURE_GAIN=-33, listed in the known issues
   * - 59
     - 32 channels, ACQ_N = 512, seed 5 of test-tb-acq-pairs. Channel 16 sees the 20 dB burst of channel 15 and the 13 dB burst of channel 17, 117 frames later, both near +300 kHz. One entry holds the up line of channel 17's burst at folded bin 64 and detects on it, and the loud up peaks of channel 15's burst at bins 122 and 123 lie more than 8 bins away, so they never restart it. Channel 15's burst reaches its down-chirps first, and its down line at bin 101 (203 times mu) crosses the entry, whose own up cell has fallen to 18 times mu. The entry confirms on that line and resolves U of one burst with D of the other, t_sync 7461 and -56,686 Hz, which is neither burst nor an image of either, so it is released.
     - medium
     - None yet. This is the pairing of case 23 across two neighbours' bursts that reach their down-chirps 117 frames apart. The proposal of case 47, a crossing only when the entry's mean up excess is at least the excess of the down cell, would refuse this crossing (52 against 199 times mu).
     - test-tb-acq-pairs, test-tb-acq-pairs-1024 (channel 16 with seed 4), listed in the known issues
   * - 60
     - 32 channels, ACQ_N = 1024, seed 4 of test-tb-acq-pairs-1024. Channel 12 sees the 21 dB burst of channel 11 at -341.9 kHz, which its 640 kHz sample rate folds to +298.1 kHz. It confirms that alias with balanced peaks and the half-chirp shift, at +138,118 Hz and t_sync 7023, 256 frames ahead of the burst. The half-chirp relation compares absolute frequencies, and this confirmation lies 480 kHz from the burst, so nothing relates the two and it is released.
     - medium
     - None yet.
     - test-tb-acq-pairs-1024, listed in the known issues
   * - 61
     - Preambles at -12 dB SNR at the input level of the top-level scenes, with noise of 25.2 per rail in a channel (make acq-measure-model ACQ_MEASURE_N=512 ACQ_MEASURE_GAIN=-33). 392 get no confirmation, and 341 of those are detected right at the level of test-acq-measure. A bin of the FFT output holds a mean noise power of 2.48 from the input, and the rounding in the FFT adds about 1.0 to it at any level, which is 1.5 dB more noise here (2.6 dB at ACQ_N = 1024). The tone of a burst keeps its power. mu truncates the mean bin power of about 3.5 to 3, so ACQ_PRE_THRESH stands at 13.8 times the noise rather than 16, and a cell of noise alone passes it in 16 % of the windows, against 2 % at the level of test-acq-measure. Traced through the model, the step that fails is mostly the choice of the down bin at the crossing. In 247 of the 341 the entry crosses onto a cell that holds no down line, in 114 of them the peak of case 58 at folded bin 0 or H - 1. In 116 of the 247, kq is the burst's line and the group-peak rule replaces it by a noise cell that passes ACQ_PRE_THRESH and half of Cd[kq] and lies nearer k_g. Channel 14 with a preamble at frame 80,654.64 and +49.3 kHz crosses at grid point 84,991 at both levels. At -33 dB, Rc is 47 frames early, so k_g = 128, and kq = 174 is the line (18.7 times mu). Folded bin 107, a cell of noise, becomes kd, and the confirmation sum reaches 4.7 times zd. At the level of test-acq-measure no cell of noise passes the threshold there, kd = 174 and the sum is 29.3 times zd. Of the other 94, 62 cross on the line or one or two bins beside it and sum only 4.1 to 11.8 times zd, 13 cross, mostly onto a cell of noise, are taken back and never cross again, 12 are detected but never cross, 4 are never detected, and 3 are resolved half a chirp off and discarded beyond 180 kHz. At ACQ_N = 1024, where kd = kq and no level gate applies, 768 of the 941 preambles with no confirmation are detected right at the level of test-acq-measure. 553 of them cross onto a cell that holds no down line, 368 of those onto the peak near bin 0, and 132 cross on or beside the line and sum too little.
     - high
     - None yet. The FFT must keep bits below the LSB of its halvings at this input level, and halve without bias as case 58 asks. In a copy of the model at ACQ_N = 512 and this level, mu kept to 1/256 gave 75.50 % and no false alarm, halving with round half to even gave 84.30 % and none, both gave 89.10 % and none, and two more bits through the FFT (the dechirp products scaled by 4) with round half to even, or four more bits with the present rounding, gave 94.45 % and none, against 94.75 % at the level of test-acq-measure. At ACQ_N = 1024 the same changes gave 37.20 % (183 false alarms), 79.10 % (81), 73.90 % (0), 82.90 % (0) and 83.95 % (0), against 84.40 % at the level of test-acq-measure. Each changes the FFT and noise rules of the acquisition chapter, the model and the RTL.
     - make acq-measure-model ACQ_MEASURE_N=512 ACQ_MEASURE_GAIN=-33, make acq-measure-model ACQ_MEASURE_GAIN=-33, listed in the known issues

A review of the budgets with the changed chapters found no failing case, but the argument for all 64 contexts starting in one sweep changed. At ACQ_N = 512 the 64 contexts need 1,247 frames in total to catch up against a margin of 760 frames before the ring overwrites, so the sequential argument no longer holds. It holds because the round robin gives each of 64 lagging contexts 2.03 tokens per frame, so no context falls further behind than it was at allocation, whose backlog is at most 1,286 frames against 2,046 in the ring.

The budget review also found the acquisition margin thin: confirming on two down-chirp windows alone gave 98.5 % to 99.5 % detection with ideal arithmetic. Every window that overlaps the down-chirp pair by at least half and ends by t_sync now confirms. The detection measurement (test-acq-measure, and make acq-measure-full over 2,000 preambles) covers it and still misses the target.
