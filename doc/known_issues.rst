Known issues
============

This list holds every test that fails, every target that is not met, every feature that is not built yet and every weakness found by a test, a proof or by reasoning. A failing test listed here does not fail make test, which reports it on a line of its own. Each entry gives the make target or the finding and the reason.

Failing tests
-------------

* Test ``test-acq-512``: the RTL agrees with the C model and with the chapter's reference on every confirmation, but the scene check fails. A false confirmation appears on channel 3 at t_sync 7742 (+75.6 kHz, metric 267) after the data of the strong +150 kHz burst ends. The acquisition rules let data that follows a preamble open and feed a candidate.
* Test ``test-acq-1024``: the RTL agrees with the model and the reference. The +150 kHz burst owned by channel 12 is confirmed again by channel 13 one chirp late (t_sync 6582, -170 kHz).
* Test ``test-acq-ch16``: the RTL agrees with the model and the reference. A false confirmation appears on channel 15 at t_sync 7160 (+75 kHz) after a strong burst's data.
* Test ``test-acq-measure``: detection at -12 dB SNR per channel sample is below the target (see Targets).
* Test ``test-model-review``: 3 of 9 whole-block scenes fail in the model. A centred burst on channel 5 at 20 dB loses to its images on channels 4 and 6, half a chirp early at +/-160 kHz, because images are decided by a metric that is exact only to a factor of two. A burst at +90 kHz on channel 5 is released by channel 6. The RTL follows the same chapter.

Targets not met
---------------

=====================================  ==================================  =====================================================================
Target                                 Figure                              Where measured
=====================================  ==================================  =====================================================================
Detection >= 99 % at -12 dB            95.4 % over 2,000 preambles         make acq-measure-full, in the chapter's reference, bit-exact to the RTL and the model on the scenes of test-acq-*
Detection, CI subset                   96.9 % (62 of 64)                   make test-acq-measure
False alarms <= 1 per 10,000 windows   0 in 10,000 windows (met)           make acq-measure-full
=====================================  ==================================  =====================================================================

Not built yet
-------------

* The capacity test (all 32 channels carrying 160 ksym/s bursts, 64 contexts busy, output stalled half the time, no overrun and no lost record) is not written.
* The reconfiguration test (500 random commits and 20 coefficient swaps under traffic, records of channels not addressed by a commit bit-identical to a run without it) is not written. The top-level testbench randomizes output backpressure and burst parameters, but not reset timing or commit sweeps.
* A directed acquisition scene that isolates the 160 kHz ambiguity with exactly equal split peaks (ACQ_N = 1024, offset 0, chirp boundaries in the middle of the windows) is not written. The review scenes start bursts at several phases of the window grid.
* A top-level test of a commit landing in the same cycle as a confirmation is not written. The rule is checked at the register file by test-reg.
* Coverage of the acquisition, pilot, interpolator and soft-bit units and of plk_top is not collected, because their tests do not yet take the coverage flags. make coverage therefore fails.

Weaknesses
----------

* plk_cpi keeps its symbol buffer in 264 rows of 128-word register-file macros. Its write address was computed in the cycle that drives every row, which left -1,967 ps of setup slack after floorplan (make -C syn unit-cpi). The write address, enable and data are now registered one stage ahead of the buffer (test-pil, test-pil-small and test-chain pass), but the unit has not been timed again, the address and data still drive 264 macros, and a 64-way decode to the per-context pilot-length flag fails by 29 ps. The buffer needs a deeper organization.
* plk_acq meets 333 MHz after floorplan by only 128 ps, on the sweep start that compares chz_frame_newest with the next grid point and adds the hop in one cycle. It is expected to fail after placement.
* plk_top has no synthesis or timing figure, because make synth did not finish technology mapping of the flat netlist within an hour. Only plk_in has been taken into layout, and its detailed routing has not finished.
* Acquisition holds a confirmation for up to CHIRP_N / 2 + 7 x ACQ_N / 4 + 63 frames after t_sync to compare images across channels. The sample ring was deepened to max(4 x ACQ_N, 2048) frames to cover it, which doubles the ring RAM.
* Acquisition cannot tell apart two offsets 320 kHz apart when the preamble starts near the middle of a chirp and the burst lies beyond +/-160 kHz. The channel keeps the smaller one.
* The config-crossed and overrun flags follow the exact span only while at most four swaps or overruns fall between a preamble's first frame and its allocation. A reset of plk_ctx alone also clears the kept frames.
* plk_tim limits each block's correction to a quarter symbol, so a symbol-clock drift above 1/256 symbol per symbol cannot be followed, and a drift of 3e-3 still costs a few bit errors at high SNR.
* In model runs 0.5 dB below the BER operating point, one seed of three gave five bursts with more than 1,000 bit errors, with the timing corrections small. The cause lies after plk_tim and has not been found.
* The model cannot mark a lost input sample, so top-level records that carry the overrun flag are compared on their framing fields only.
* Nothing proves that every context is eventually closed. The proofs cover safety properties only (doc/formal.rst).
* The mutants in rows 17 (plk_pil) and 19 (plk_cpi) of dv/mutants/table.tsv survive their test. Neither has a new test or an equivalence proof yet.
