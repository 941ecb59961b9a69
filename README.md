# Polokwane-RX

Polokwane-RX is a 32-channel burst BPSK receiver for a LEO satellite IoT gateway, written in Verilog-2005 for ASAP7 at 333 MHz. It channelizes 10.24 Msps of complex baseband into 320 kHz channels, acquires chirp preambles over +/-48 kHz of Doppler, demodulates up to 64 bursts at once on one time-shared chain at 20 to 160 ksym/s, and emits one record of soft bits and metadata per burst.

```
 s_axis + time_base
        |
     plk_in --> plk_chz --> sample ring + frame tags
                                 |                    |
                              plk_acq                 | channel samples
                                 | confirmations      v
                              plk_ctx === tokens ===> plk_rot -> plk_mf -> plk_tim -> plk_pil
                                 ^  ^                    ^                             |  |
                                 |  |                    +---- frequency, rate --------+  |
                                 |  +--- end frame, truncation ------------------------+  v
                                 |                       plk_llr <----------------- plk_cpi
                                 |                          |
                                 +--- record sent ------ plk_out --> m_axis
 APB4 --> plk_reg --> configuration, commits, coefficients, counters, irq
```

## Features

- AXI4-Stream input of 16-bit I/Q at up to NUM_CH x 320 ksps with a 64-bit time base, DC removal and overrun handling that never slips the commutator.
- 2x-oversampled polyphase filter bank with double-buffered coefficients that swap at a frame boundary.
- Chirp preamble acquisition with one shared radix-2^2 FFT, CFAR detection, and deduplication across neighbouring channels with the 320 kHz ambiguity resolved from a neighbour's evidence. Detection is below its target, acquisition loses most bursts when every channel carries two preambles at once, and some images and aliases are still released (doc/known_issues.rst).
- NUM_CTX burst contexts with configuration snapshots chosen by the preamble's first frame, defined termination frames and exactly-once release.
- Demodulation chain: NCO with frequency and rate terms, halfband decimation, RRC matched filter, spectral-line timing recovery with a cubic Farrow interpolator, sync-word search, pilot-aided carrier recovery with squared-symbol frequency estimates, a smoothed Doppler-rate estimate limited to +/-1 kHz/s, loss-of-lock detection on pilot phase and pilot energy, carrier-phase interpolation and 8-bit LLRs.
- One 64-bit AXI4-Stream record per burst with a four-word header.
- APB4 registers with shadow and committed channel banks, epochs, counters and a level interrupt.

Records are bit-exact against the model in every unit and top-level test.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | Synthesizable Verilog-2005, one module per file, file list rtl/plk.f, include files in rtl/include/, RAM wrappers and the reset synchronizer in rtl/common/ |
| dv/ | Bit-accurate C model (dv/model/), class-based SystemVerilog testbench (dv/tb/), unit testbenches (dv/unit/), bound checkers (dv/checkers/), NumPy/SciPy model (dv/pymodel/), mutants (dv/mutants/) |
| doc/ | Specification in reStructuredText, starting at doc/index.rst. The port and register interface is doc/interface.rst |
| sw/ | C register header plk_regs.h |
| syn/ | OpenROAD flow configuration and constraints |

## Building and testing

The test command is `make ci`. It runs lint, elaboration, every test (the formal runs among them), every mutant row and the coverage merge from one pool of JOBS slots (dv/run_tests.py), longest chain first, and prints the wall and CPU time of each job. CI calls it through `.ci/run`, which also installs SciPy with pip and ccache with apt. Verilator's output compiles through ccache when it is installed, so that the mutant rows rebuild only the files that their fault changes.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on every shipped build (default, NUM_CH 16, NUM_CTX 8 and 32, ACQ_N 256 and 1024, MAX_PILOT_SPACING 128, and the fast test build) |
| make elab | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| make test | Unit and top-level tests, in parallel, ending with a line of passed and failed counts |
| make mutants | Runs every row of dv/mutants/table.tsv, each a deliberate one-line test bug applied to a copy of rtl/, against the test that should catch it, and fails if a row that is not waived or listed survives |
| make coverage | Merges the line, branch and cover-point coverage that make test left over the unit tests and fails under 90 % of lines or branches, on an exclusion without a reason, or on an unhit cover point that dv/coverage/unhit.txt does not list (doc/coverage.rst) |
| make synth | Bottom-up synthesis of the whole block with the OpenROAD flow (each unit alone, plk_top around black boxes), then floorplan and timing at the WC corner (outside CI) |
| make pnr | Lays out each unit through the OpenROAD flow and times the routed layout at the WC and BC corners, with the recovery and removal of the reset from clock tree synthesis on. Units of at most 40,000 cells are laid out whole, plk_ctx, plk_reg and plk_cpi with the fast parameters, and plk_chz, plk_acq and plk_pil as their submodules (outside CI) |
| make gl-reset, make gl-test | Simulate the synthesized netlist of the fast build, in Icarus through reset from unknown state and in Verilator with the top-level burst test (outside CI) |

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, GCC, ccache and Python 3 with NumPy and SciPy.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Demodulation BER at 20 ksym/s, 16 pilots every 256 symbols, random timing, residual offset and +/-1 kHz/s, 300,000 symbols | within 0.6 dB of theory at 1e-3 (at most 1e-3 at Eb/N0 = 6.79 + 0.6 dB) | 5.5e-4 at 7.39 dB through plk_rot to plk_llr in the RTL, every LLR equal to the model, 147 of 147 bursts complete | make test-chain-ber |
| BER 0.5 and 1 dB below the operating point, pilot-grid check on | | 1.01e-3 at 6.89 dB, 1.83e-3 at 6.39 dB, every pilot block on the grid | make chain-ber-sweep |
| Implementation loss of the bit-accurate chain | | 0.10 dB at BER 5.3e-4 | make test-pymodel |
| Applied Doppler rate at 7.39 dB, 20 to 160 ksym/s, pilot spacings 32 and 128 | within +/-1 kHz/s | -1,000 to +846 Hz/s, rms error about the true rate 224 to 780 Hz/s | make test-chain-rate |
| Bursts that stop transmitting mid-payload, every symbol rate | ended by loss of lock within 4 noise blocks | 64 of 64, at the 2nd or 3rd noise block | make test-chain-stop |
| False ends by loss of lock at the BER test's operating point | | none in 147 bursts | make test-chain-ber |
| Acquisition detection at -12 dB SNR per channel sample | at least 99 % | 94.75 % over 2,000 preambles on plk_acq at 32 channels, ACQ_N = 512 (missed). 73.20 % in the model at an input level 33 dB lower | make test-acq-measure, make acq-measure-model ACQ_MEASURE_N=512 ACQ_MEASURE_GAIN=-33 |
| Acquisition false alarms on noise | at most 1 per 10,000 windows | 0 in 10,016 windows on plk_acq. At an input level 33 dB lower, that of the top-level scenes, the model gives 8 at ACQ_N = 512 and 371 at 1024 (missed, doc/known_issues.rst) | make test-acq-measure, make acq-measure-model ACQ_MEASURE_GAIN=-33 |
| Acquisition under full load: two bursts on each of 32 channels in eight rounds at 12 dB and -6 dB | | 180 of 512 bursts confirmed right, 186 confirmations of no burst | make test-acq-busy |
| Capacity: 32 channels at 160 ksym/s, output stalled half the time | 64 contexts busy, no overrun, no lost record | peak 26 of 64 contexts with preambles within 4 frames and 47 of 64 with exact offsets (missed), 21 and 16 of 64 bursts with a complete record, no overrun, no ring truncation, every record bit-exact, every context freed once, ring backlog 971 of 2,046 frames, record queue 2 | make test-tb-capacity |
| Reconfiguration: 500 commits and 20 swaps under traffic | records of channels not addressed by a commit bit-identical to a run without the commits | 58 of 58 bystander records identical, 464 of 464 records equal to the model, over two scenes with 502 commits (160 refused commits tried), 20 swaps and 447 config-crossed records | make test-tb-reconfig |
| Filter-bank MAC schedule per frame | within 480 of 520.8 cycles | 391 cycles (199 at 16 channels) | make test-chz, test-chz16 |
| Sample ring port, busiest frame at rated input | at most 520 cycles | 422 cycles, no slot missed | make test-chz |
| Acquisition sweep at 32 channels, ACQ_N = 512 | within 256 frames | 75 frames | make test-acq-512 |
| Context manager token rate | 130 tokens per frame | 130 per 520 cycles | make test-ctx |
| Formal proofs at 2 channels and 4 contexts | commit atomicity, exactly-once context use, record framing, progress within a bound | proved by k-induction, with START within 18 cycles, the record freed within 424 cycles of its CLOSE, round-robin fairness of the token arbiter (at most 3 other grants), the progress invariants and the token-port window of the sample ring, 14 runs passing in 237 s one proof at a time (2 cores), the longest proof 59 s | make test-formal |
| Context token and CLOSE progress at 2 channels and 4 contexts | | proved by k-induction at depth 10 in 134 to 162 s at 2 cores, with the invariants of make test-formal taken as given: the next token within 509 cycles of its revisit time and the CLOSE within 540 cycles of the end. The random runs, with quick restarts and with reports aimed at the issue stage, stay within 48 and 64 cycles | make test-formal-progress, make test-formal |
| One-line RTL faults | 30 rows, each caught, at most two waived | 30 rows, every one run in CI: 28 caught and rows 9 and 12 waived with reasons in make ci at commit 8c652b0. Row 8's line left with a plk_ctx change, and row 34 was drawn in its place | make mutants |
| make ci in a clean clone (.ci/run, empty HOME) | within 100 minutes at 2 jobs, inside the 120-minute CI limit, aim 30 minutes at 8 jobs | 66 min 17 s for .ci/run at 2 jobs (make ci 3,976 s), pinned to 2 cores while two other cores carried test runs and four carried layout runs, with 7,233 s of CPU in the jobs other than mutant rows, 139 passed and 0 failed, 9 known failures as listed, 28 mutant rows caught and rows 9 and 12 waived, at commit 3b8e593. 61 min 49 s at commit 8c652b0, before test-acq-review-cases, under like load. 41 min at 6 jobs at commit 7e785f2 on a shared 8-core host. Not timed at 8 jobs on an idle host since | make ci |
| Line and branch coverage | 90 % | 99.9 % of lines (6,602 of 6,607) and 99.8 % of branches (4,273 of 4,280) over the unit tests and the formal simulation, with 72 cover points hit and 1 listed, in make ci at commit 3b8e593. The top-level tests build without coverage (listed) | make coverage |
| Whole block at 333 MHz, WC corner, after floorplan (no wires, no fanout buffering) | no negative slack, and 400 ps kept for placement | +665.3 ps worst (inside plk_pil), no endpoint below +400 ps, every path between units above +1,495 ps, 710,499 standard cells, at commit cb364be | make synth |
| plk_acq alone, WC corner, after floorplan | as above | +639.1 ps (u_cand.w_sre[0] to u_cand.w_sre[45], 44 cells), no endpoint below +400 ps, 242,766 standard cells and 46 macros, at commit 29e5036 | make -C syn unit-acq |
| Layout of every job of make pnr, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | 17 of 19 jobs pass with the reset timed, with 0 DRC violations and no unrouted net: plk_in, plk_llr, plk_out, plk_rot, plk_mf, plk_tim, plk_ctx-fast, plk_reg-fast, plk_cpi-fast, plk_chz_pfb, plk_chz_fft, plk_acq_reader, plk_acq_dechirp, plk_acq_spec, plk_acq_release, plk_acq_fft-fast and plk_pil_est. Their worst slack over both corners is setup +127.7 ps (plk_acq_release, WC, a recovery check), hold +6.8 ps (plk_acq_fft-fast, BC), recovery +127.7 ps (plk_acq_release, WC) and removal +124.9 ps (plk_acq_spec, WC). plk_chz_ring failed at global routing and has not passed since. plk_acq_cand reached global routing with -4.8 ps of setup slack at WC on a path that the present RTL registers, and its detailed router needs more memory than the machine has (doc/implementation.rst) | make -C syn pnr-<job> for each job named |
| Fast netlist from unknown state in Icarus | every control output known after reset | 519 cycles with 0 errors, ID read after 2 wait cycles, on the netlist of commit b60608a | make gl-reset |
| Fast netlist, one burst under backpressure in Verilator | record equal to the bit-accurate model | Not finished. On the netlist of commit 0b7f47c the test runs at 300 to 650 cycles per second on the shared machine, depending on its load, and it needs 3.7 million cycles, 1.5 to 3.5 hours (doc/implementation.rst) | make gl-test |

doc/known_issues.rst lists every target not met, every test that fails and every feature not built yet.
