Verification
============

The block is verified against one bit-accurate reference model in C (dv/model/), written from this specification without reference to the RTL. The model generates the burst waveforms and predicts every confirmation, token and record. Testbenches call it over DPI-C or read what its driver writes. Where the model and the RTL disagree, the specification decides which one is fixed.

Environment
-----------

======================  ===============================================================================
Part                    Contents
======================  ===============================================================================
dv/model/               Bit-accurate model of every unit and of the whole block, waveform generator, filter-bank prototype design, DPI-C package
dv/tb/                  Class-based SystemVerilog testbench of plk_top in Verilator: input driver with the time base, APB driver and register model, output monitor and record parser, scoreboard against the model, sequences, probes of context occupancy, ring backlog and the record queue, cycle watchdog
dv/unit/                Unit testbenches, each comparing one unit or one group of units with the model or with a reference written from its chapter. The rot, pil and chain testbenches share their stage wiring, channel model, token schedule and model checks through include files in dv/unit/chain/
dv/checkers/            Bound SystemVerilog checkers with concurrent assertions on handshakes, FIFOs and invariants of each unit and of the top-level ports, including the pilot grid (plk_grid_chk), the symbol-buffer write queue of plk_cpi and the read-back of every buffered symbol with its own entry and its segment's descriptor. Every checker is bound in every top-level test
dv/formal/              SymbiYosys proofs of commit atomicity, exactly-once context use, record framing, START, token, CLOSE and record progress and the token-port window of the sample ring at small sizes, and the same properties as assertions in a Verilator run
dv/pymodel/             NumPy and SciPy floating-point model of the demodulation chain, bounds on the phase and LLR error of the bit-accurate path, theoretical BPSK BER
dv/coverage/            Coverage build options, the merge and report script of rtl/ line, branch and cover-point coverage, exclusions and the list of cover points that no test reaches
dv/mutants/             One-line RTL faults applied to copies of rtl/, with the table of faults and the test that must catch each
======================  ===============================================================================

Every simulation starts from random initial state (+verilator+rand+reset+2) with assertions on, uses fixed seeds and stops on a cycle watchdog. Each test prints its progress and ends with a line of passed and failed checks. The top-level testbench, the acquisition scenes and the detection run also print every failed check on an indented line that begins with FAIL, followed by its message.

Tests
-----

=============================  ==========================================================================================
make target                    What it runs
=============================  ==========================================================================================
test-in                        Ingest: DC removal against a bit-exact reference at every shift, bypass, saturation, overrun with zero insertion, runs of lost samples with far more than 16 frame ends and their timestamps, tready around reset, reset under traffic
test-reg                       Register file at 32 and 16 channels against a cycle-level register model: every register, every PSLVERR case, commit refusal and hold end (also across the frame-index wrap), snapshot selection with a same-cycle commit, disables, counters, W1C collisions, interrupt, accesses in the first cycle after reset
test-chz, test-chz16,          Channelizer against the model at 32 and 16 channels and with the 2048-frame ring: zero frames before the first swap,
test-chz_acq1024               swaps at frame boundaries under traffic, overruns, tones in their channels, worst-case ring port occupancy with the slot assertion, ring wrap and lost reads, stamp ageing, reset with a swap pending
test-acq-fft                   Acquisition FFT at 256, 512 and 1024 points against reference vectors
test-acq-256, -512,            Acquisition against the model and the chapter's reference on one 512-sample chirp waveform at each ACQ_N, with the design review scenes
-1024, -ch16                   (offsets of +/-150, +/-160 and +/-170 kHz, centred bursts at high SNR, edge bursts on channels 31 and 0, 15 and 16, and 15 and 0 at 16 channels)
test-acq-disable,              Channel disables in acquisition, held confirmations passed on by a disable, and unit resets in mid-traffic
test-acq-reset,                and while a confirmation is held
test-acq-reset-hold
test-acq-wrap                  Acquisition across the 32-bit frame wrap at 16 channels: the frames start 7,168 before the wrap, the testbench moves the unit's sweep grid with them after reset, and a burst at the centre of channel 0 has t_sync 20 frames after the wrap, where a last release left at its reset values (frame 0, offset 0) would suppress it
test-acq-entry                 Strong bursts whose bins an acquisition entry took before their preambles, at 16 channels and ACQ_N = 256: a lone up-chirp three chirps ahead of a 15 dB burst on the same carrier on four channels, and bursts of 10 to 20 dB after 4,000 to 9,500 frames of noise, each confirmed at its t_sync with its offset within a quarter bin
test-acq-measure               Detection over 2,000 preambles at -12 dB SNR per channel sample and false alarms over 10,016 noise windows, measured on plk_acq in Verilator at 32 channels and ACQ_N = 512, with every confirmation checked against the model and misses listed by outcome, offset and phase
test-acq-strong                Bursts at +20 dB at every symbol rate and both roll-offs, each with its whole payload, at +/-2.5 and +/-155 kHz: only the preambles may be confirmed, once each, at the owning channel
test-acq-split                 ACQ_N = 1024 with preambles half a chirp off the reference at 0 and +/-160 kHz, so that the split peaks are equal
test-acq-phase                 ACQ_N = 1024 with 32 strong bursts within +/-48 kHz whose preambles start 0.35 to 0.45 and 0.55 to 0.65 chirp into the reference period and at four other phases, each confirmed once at its own t_sync and offset
test-acq-crossing              ACQ_N = 1024 with 32 bursts of 10 to 20 dB within +/-46 kHz, alone on their channels after noise, whose preambles start 0.78 to 0.87 chirp into the reference period with tone B between two bins, each confirmed once at its own t_sync with its offset within a quarter bin
test-acq-phase-late            ACQ_N = 1024 with 32 bursts of 10 to 20 dB at positive and negative offsets within +/-46 kHz, alone on their channels after noise, whose preambles start 0.70 to 0.80 and 0.93 to 1.0 chirp into the reference period, each confirmed once at its own t_sync with its offset within a quarter bin
test-acq-busy                  Full load on 32 channels: two bursts near -80 and +80 kHz on every channel in eight rounds (neighbours staggered by 120 to 170 frames, started together with 3 to 8 kHz shifts, at one t_sync, and half a chirp apart) at 12 dB and -6 dB. Every burst must be confirmed exactly once at its channel, t_sync and offset, with no other confirmation
test-acq-review-cases          Design review cases 37, 38 and 40 at 32 channels and ACQ_N = 512: 32 pairs of bursts on one channel 80 frames and 50 kHz apart, whose up tones share a folded bin, at 14 dB and -12 dB, 64 bursts at -12 dB at +/-150, +/-160, +/-170 and +/-200 kHz from a centre with start phases 0, 128, 256 and 384 frames, and 32 pairs of -12 dB bursts at one offset whose starts lie 512 or 1,024 frames apart. Every burst must be confirmed exactly once at its channel, t_sync and offset, with no other confirmation
test-ctx                       Context manager at 8 and 64 contexts: allocation, drops, START before data before CLOSE, termination reasons racing, exactly-once free, close before the first data token, confirmations that start aborted at a kept disable frame, frees in the cycles of new allocations, swap and overrun flags against exact spans, timestamp capture, token throughput
test-out                       Record output at 8 and 64 contexts under random backpressure against records built from the tokens sent, close during a long LLR stream, id reuse at once
test-rot, test-rot-ctx8        plk_rot, plk_mf and plk_tim against the model at every symbol rate and roll-off, residual offsets up to 312.5 Hz, Doppler rate, Farrow wraps in both directions, updates during catch-up, interleaved contexts, saturation, reset in mid-traffic
test-pil, test-pil-small       plk_pil, plk_cpi and plk_llr against the model at 64 contexts with PS up to 512, and at 8 contexts with PS up to 128, and noiseless bursts at PL 8 and 16 whose noise estimate falls just below zero, which must be clamped to 1 with every LLR saturated and the SNR equal to LOG(M^2)
test-chain                     plk_rot to plk_llr against the model at every symbol rate, both roll-offs, both pilot lengths and several spacings, Farrow wraps, residual offsets over the 0.25-bin range, Doppler rate, wrong sync word, loss of lock, close before the first data token, close during a long readout with the id reused at once, catch-up at 160 ksym/s with PS 32, Farrow wraps on the first and last pilot symbol at +/-2e-4 drift in both directions, the drift limit at 20 and 160 ksym/s, +/-1 kHz/s at every rate, the carrier phase through +/-pi between pilots with both interpolations, loss of lock, sync words that need the first and the last searched symbol, and every pilot block checked on the grid
test-chain-ber                 Demodulation BER through plk_rot to plk_llr in Verilator over 300,000 symbols at 20 ksym/s with 16 pilots every 256 symbols, random timing, residual offset and Doppler rate, every token, update and LLR against the model, pilot grid checked, and no burst ended by loss of lock
test-chain-ber-seed            The seed whose fourth burst once took the wrong carrier branch 0.5 dB below the operating point, through the RTL
test-chain-rate                The applied rate word at every symbol rate with pilots every 32 and every 128 symbols, 8 pilots in half of the cases and 16 in the others, at the Eb/N0 of test-chain-ber, through the RTL against the model. Every applied rate must lie within +/-1 kHz/s and its rms error about the burst's own rate must not exceed 1 kHz/s
test-chain-stop                Bursts that stop transmitting mid-payload, 16 at every symbol rate with 8 or 16 pilots every 64 symbols, through the RTL against the model. Each must end by loss of lock by the fourth pilot block that holds no symbol of the burst
test-tables                    The spacing, noise and decibel tables of the chain against their formulas
test-model,                    Model self-tests, also over DPI-C, and whole-block scenes of the design review
test-model-review
test-tb-regs                   Top level: registers, PSLVERR cases and the commit path
test-tb-reset                  Top level: reset in mid-traffic, and an APB access and an input sample in the first cycle after reset
test-tb-burst-fast,            Top level: one burst through acquisition, one context and its record, bit-exact against the model, under random output backpressure, in the fast build and the default build
test-tb-burst-default
test-tb-commit                 Top level: commits during traffic, the next preamble takes the new settings, the burst in flight keeps its snapshot and epoch
test-tb-review                 Top level design review cases: disable during a long readout with the id reused, disable right after a confirmation, two swaps inside one burst, an overrun inside a burst, the same traffic at two output loads
test-tb-matrix                 Top level: four bursts, two overlapping, under backpressure, bit-exact, with every counter and interrupt source, in the fast, default and ctx32_acq1024 (NUM_CTX 32, ACQ_N 1024) builds
test-tb-counters               Top level: every counter against the testbench's own count (a channel-edge duplicate, an abort, an input flood whose lost samples go to the model, refused commits and swaps), every IRQ_STATUS source with enable, clear and the level output, and SWAP.COUNT against the accepted swap requests (also in every corner test)
test-tb-full                   Top level: every context busy with the output stalled at NUM_CTX 8 and 64, then seven lone bursts, so that confirmations of placed bursts alone exceed the contexts. Drops counted, no context evicted, freed contexts taken again
test-tb-meet                   Top level: a commit one cycle before, in the cycle of, and one cycle after a confirmation on the same channel
test-tb-swaps                  Top level: coefficient swaps mid-burst, mid-preamble and in consecutive frames, refusals while a swap is pending, the config-crossed flag
test-tb-disable                Top level: disables mid-preamble (no record, acquisition resumes), mid-segment and during readout (aborted records of whole segments)
test-tb-held-disable           Top level, fast build: a channel is disabled after its burst is confirmed and before the sweep that would release it. The burst must give exactly one aborted record holding the segments closed by the disable frame, and no confirmation may leave before the disable. The channel is then enabled again with seven others, and one burst on each must take all eight contexts at once, with the output stalled, and give its own complete record
test-tb-neighbour-disable      Top level, fast build: a burst 150 kHz above the centre of channel 5 while channel 6 is disabled before the releasing sweep, and again during the confirmation windows. Each burst must give one complete record from channel 5 and no other record within 640 frames on either channel, and later bursts on both channels must each give a complete record
test-tb-neighbour-full         Top level, fast build: two preambles on channel 6, 900 frames apart, take both of its candidate entries, and a burst 150 kHz above the centre of channel 5 starts 1,100 frames after the second. Every burst must give one complete record from its own channel, the boundary burst no other record within 640 frames on either channel, and later bursts on both channels must each give a complete record
test-tb-reset-random           Top level: three resets each on two seeds at random points under random commits, swaps and disables, an APB access and an input sample in the first cycle after each reset
test-tb-flood                  Top level, fast build: an input flood of 400 cycles whose lost samples hold more than 16 frame ends, with one burst's t_sync frame late in the flood and another's while its zeros drain. Both records must equal the model, timestamps included
test-tb-chain                  Top level, fast build: four bursts on air together with +/-1 kHz/s, +/-2e-4 symbol-clock drift, both pilot lengths and both interpolations, bit-exact
test-tb-capacity               Top level, default build: two 160 ksym/s bursts on every channel near -80 and +80 kHz with every preamble starting within 4 frames, even channels 3 to 8 kHz above and odd channels 3 to 8 kHz below those offsets, and the same load with exact offsets (neighbours 320 kHz apart), tready high on half the cycles. No overrun, no ring truncation, confirmations equal to records plus drops, every record against the model, every context started and freed once, every burst one complete record, all contexts busy at once, and the peak context occupancy, ring backlog and record queue depth reported
test-tb-reconfig               Top level, default build: four scenes (seeds 92 to 95) of 125 random commits and 5 coefficient swaps under traffic on all 32 channels, each run again without the commits. Records of channels that no commit addressed must be identical in both runs, and every record must equal the model. The epoch, snapshot and crossed flag of every record are also checked against the landed commits and swap frames. About a third of the commits are first tried together with a held channel and must be refused
test-tb-ring-trunc             Top level, ch16 build: 80 bursts at 20 ksym/s in five 64 kHz sub-bands per channel with the input at one sample every 25 cycles, above the rated rate, until a context loses its next frame from the ring, then every channel disabled. Ring-truncated and aborted records are compared with the model as prefixes at segment boundaries, and CNT_RING_TRUNC and IRQ_STATUS.RING_TRUNC with the records
test-tb-acq-edge,              Top level: bursts at +/-150, +/-160 and +/-170 kHz from channel centres and across the wrap between the last channel and channel 0, one complete record each from a channel that owns the offset, bit-exact,
test-tb-acq-edge-default       in the fast and the default builds
test-tb-acq-chirp,             Top level, all channels enabled with noise: four bursts of 15 dB at +20 kHz with t_sync near frame 7,700 at several phases of the window grid, each with a lone up-chirp on its carrier and chirp phase 1,536 frames ahead of its preamble, and two bursts at -44 kHz without one,
test-tb-acq-chirp-default      in the fast and the default builds. Every burst must be confirmed within 312.5 Hz of its offset and give exactly one record, from its own channel, complete, at its t_sync within 4 frames and its offset within 312.5 Hz, with every LLR of the sign of its sent bit. Every record must also equal the model
test-tb-acq-after-noise        Top level, fast build: five bursts of 10 to 20 dB at up to 42 kHz from their centres, on channels three apart, with t_sync after frame 9,000 and noise alone before them, checked as in test-tb-acq-chirp
test-tb-acq-split-phase        Top level, ctx32_acq1024 build: ten bursts of 13 to 17 dB at 20 to 45 kHz above and below their centres, on channels three apart, whose preambles start 0.35 to 0.45 or 0.55 to 0.65 chirp into the reference period of the acquisition windows, checked as in test-tb-acq-chirp
test-tb-acq-pairs-ch16-1024    Top level, ch16_acq1024 build: the pair scene of four pairs of strong bursts two channels apart at nearly one offset and t_sync, and after it a second round of two fixed pairs, channel 2 at -15,921 Hz with channel 4 at -13,553 Hz 35 frames later, and channel 9 at -6,604 Hz with channel 11 at -4,236 Hz, where the middle channel sees the stronger burst's alias 2.4 kHz from the weaker one. Every burst must give one complete record on its own channel at its t_sync with every LLR equal to the model, and the channel between the bursts of a pair must give none within 1,100 frames of their t_sync
test-tb-acq-late-phase-wide    Top level, ctx32_acq1024 build: ten 20 ksym/s bursts of 12 to 20 dB on channels three apart, whose preambles start at phases spread evenly over 0.70 to 0.80 and 0.93 to 1.0 chirp into the reference period, at offsets spread evenly over -45 to +45 kHz. Two of them start 494.74 and 500.96 frames into the period at -19,009 and +13,460 Hz, where the fine offset rests on the pair sums. Each is checked as in test-tb-acq-chirp
test-pymodel                   Floating-point model against the bit-accurate chain, phase and LLR error bounds, theoretical BER
test-formal                    Proofs, bounded checks and the same properties in Verilator
test-formal-progress           Proof of the token and CLOSE bounds of plk_ctx, with the invariants that test-formal proves taken as given
=============================  ==========================================================================================

The fast build is NUM_CH = 16, NUM_CTX = 8, ACQ_N = 256 and MAX_PILOT_SPACING = 128. The ch16 build is NUM_CH = 16, the ctx32_acq1024 build is NUM_CTX = 32 and ACQ_N = 1024, and the ch16_acq1024 build is NUM_CH = 16, NUM_CTX = 32 and ACQ_N = 1024, each with the other parameters at their defaults. Unless a test says otherwise it runs the default build.

The three tests of disables around release change the channel enables only halfway between two grid points, because the model applies enables at grid points. They take the releasing sweep from the hold rule of the acquisition chapter, and every record is also compared with the model, counters included, and every context must be started and freed exactly once.

Cases from the plan review
--------------------------

Each finding of the design review has a test or run, named in the review table. Four cases concern rules that a simulation cannot reach directly, so the tests drive the unit's inputs instead:

* Stale frame stamps after 2^31 frames. test-reg drives the frame index across the 32-bit wrap and past HOLD_FRAMES, test-chz and test-ctx age the swap and overrun stamps out, and test-acq-wrap runs acquisition across the wrap, with the sweep grid of plk_acq moved there by the testbench after reset.
* The carrier phase bend from a plk_rot update inside a segment. test-chain runs 20 ksym/s with 16 pilots, 256 data symbols and a 0.25-bin residual.
* The 160 kHz ambiguity paired with half a chirp. test-acq-1024 runs the review scene, whose bursts start at several phases of the window grid, test-acq-split places preambles half a chirp off the reference at ACQ_N = 1024, so that the split peaks are equal, and test-acq-phase sweeps the start of strong preambles over the phases at which the down halves of the single confirmation window change order. test-acq-crossing places strong preambles late in the reference period, where the crossing window reads high and the coarse start must still choose the right chirp.
* The timestamp of a t_sync frame that has not yet entered the ring. test-ctx checks the captured timestamp and the aborted record of a burst disabled before t_sync.

Other checks
------------

make acq-strong-model runs strong bursts alone on their channels after long noise through the filter bank and acquisition of the model, at 16 and 32 channels, every ACQ_N and both prototype designs, and counts each burst as right (one confirmation within 2 frames of its t_sync and 312.5 Hz of its offset), late or early by a chirp, off in frequency or time, or missing, and the confirmations of no burst. It runs outside make test, takes about 20 minutes of CPU time with ACQ_STRONG_BURSTS=2000 and does not fail on misses (doc/known_issues.rst). dv/unit/acq/acq_strong.py with the configuration and --replay with a scene seed lists one scene burst by burst, and PLK_VERBOSE=2 on dv/unit/acq/acq_strong_run prints the model's resolutions and duplicates for the scene file that it leaves.

make coverage merges the coverage data that the last make test left and reports each RTL module (doc/coverage.rst). make mutants applies every row of dv/mutants/table.tsv. These are deliberate test bugs, each applied to a copy of rtl/, and each must make its test fail. The test of a row stops at the first failed check, assertion or watchdog that it reports, and a build error or a wall-clock time-out does not count as a kill. A row marked waived may survive, and its note gives the reason. Results that were measured are given in the README with the make target that measured them, and every failing test, missed target and missing feature is listed in the known-issues chapter.

Continuous integration
----------------------

CI runs ``.ci/run``, which installs what the build uses and calls ``make ci``. make ci hands every job to one pool of JOBS slots in ``dv/run_tests.py``: lint and elaboration of the shipped builds, the builds that several tests share, each test with the build that it alone needs, the formal proofs (``test-formal``, a test like any other), every mutant row and, after the last test, the coverage merge. A job starts when its builds have passed and enough slots are free, and the jobs with the longest chain of expected time ahead of them start first. A job that starts several processes of its own (a top-level test with several scenarios, the proofs, the floating-point model) takes as many slots, up to JOBS, and its builds get the same number of compile jobs. The expected times come from ``dv/run_times.tsv`` and, once a run has finished, from ``build/logs/times.tsv`` of that run. Each job's log is placed in ``build/logs/``. The run ends with one line per job and ``N passed, N failed``, and fails on any job that fails, except a waived mutant row that survives and a test listed in the known issues whose failed checks all begin with a message listed under its entry. A listed test that fails any other check, or fails with no failed check reported, fails the run.

You can run the parts on their own with ``make lint``, ``make elab``, ``make test``, ``make coverage`` and ``make mutants`` (``MUTANT_IDS=3,8`` runs two rows). make test builds the unit tests with coverage, and ``COVERAGE=`` builds them without it. The top-level tests and the statistical runs always build without coverage (doc/coverage.rst).
