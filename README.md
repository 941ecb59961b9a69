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
- Chirp preamble acquisition with one shared radix-2^2 FFT, CFAR detection, ambiguity resolution and deduplication across neighbouring channels.
- NUM_CTX burst contexts with configuration snapshots chosen by the preamble's first frame, defined termination frames and exactly-once release.
- Demodulation chain: NCO with frequency and rate terms, halfband decimation, RRC matched filter, spectral-line timing recovery with a cubic Farrow interpolator, sync-word search, pilot-aided carrier recovery with squared-symbol frequency estimates, carrier-phase interpolation and 8-bit LLRs.
- One 64-bit AXI4-Stream record per burst with a four-word header.
- APB4 registers with shadow and committed channel banks, epochs, counters and a level interrupt.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | Synthesizable Verilog-2005, one module per file, file list rtl/plk.f, include files in rtl/include/, RAM wrappers and the reset synchronizer in rtl/common/ |
| dv/ | Bit-accurate C model (dv/model/), class-based SystemVerilog testbench (dv/tb/), unit testbenches (dv/unit/), bound checkers (dv/checkers/), NumPy/SciPy model (dv/pymodel/), mutants (dv/mutants/) |
| doc/ | Specification in reStructuredText, starting at doc/index.rst. The port and register interface is doc/interface.rst |
| sw/ | C register header plk_regs.h |
| syn/ | OpenROAD flow configuration and constraints |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`. CI calls it through `.ci/run`, which also installs SciPy with pip.

| Target | What it does |
| --- | --- |
| make lint | Verilator -Wall and slang on every shipped build (default, NUM_CH 16, NUM_CTX 8 and 32, ACQ_N 256 and 1024, MAX_PILOT_SPACING 128, and the fast test build) |
| make elab | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| make test | Unit and top-level tests, in parallel, ending with a line of passed and failed counts |
| make mutants | Runs the enabled rows of dv/mutants/table.tsv, each a one-line fault applied to a copy of rtl/ |
| make synth | Full-size synthesis with the OpenROAD flow (outside CI) |

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, GCC and Python 3 with NumPy and SciPy.

## Measured results

See doc/known_issues.rst for every target not yet met and every test that fails.
