# Preamble acquisition: FFT, review scenes against the reference model and the chapter's reference,
# and the detection measurement

include $(ROOT)/dv/model/model.mk

UNIT_TESTS += acq-fft acq-512 acq-256 acq-1024 acq-ch16 acq-measure acq-strong acq-split acq-busy

ACQ_TEST_DIR := $(ROOT)/dv/unit/acq
ACQ_CASES := $(ROOT)/dv/tests/cases
ACQ_FFT_RTL := $(addprefix $(RTL_DIR)/,plk_acq_fft.v plk_acq_fft_bf.v plk_acq_fft_tw.v \
	plk_acq_twiddle_rom.v common/plk_ram_1r1w.v)
ACQ_RTL := $(addprefix $(RTL_DIR)/,plk_acq.v plk_acq_reader.v plk_acq_dechirp.v plk_acq_chirp_rom.v \
	plk_acq_spec.v plk_acq_cand.v plk_acq_mulcmp.v plk_acq_resolve.v plk_acq_cordic.v \
	plk_acq_release.v) $(ACQ_FFT_RTL)
ACQ_CHK := $(ROOT)/dv/checkers/plk_acq_chk.sv
ACQ_TB_DUT := $(ACQ_TEST_DIR)/tb_acq_dut.svh
# Unit builds compile at -O1, because with coverage counters -O2 took three times
# as long to build and ran no faster
ACQ_VFLAGS := --binary --timing --assert -O2 -j $(JOBS) --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style $(RTL_INC) -I$(ACQ_TEST_DIR) $(VL_OPT_UNIT) $(COV_VFLAGS)

$(BUILD)/acq-model/acq_model_run: $(ACQ_TEST_DIR)/acq_model_run.c $(ACQ_TEST_DIR)/acq_conf_file.h $(PLK_MODEL_LIB)
	@mkdir -p $(@D)
	@gcc $(PLK_MODEL_CFLAGS) $< $(PLK_MODEL_LIB) -lm -o $@

# FFT against the array form at every size
$(BUILD)/acq-fft/%/Vtb_acq_fft: $(ACQ_FFT_RTL) $(ACQ_TEST_DIR)/tb_acq_fft.sv
	@mkdir -p $(@D)
	@echo "building tb_acq_fft with ACQ_N=$*"
	@$(VERILATOR) $(ACQ_VFLAGS) --Mdir $(@D) --top-module tb_acq_fft -GACQ_N=$* \
		$(ACQ_FFT_RTL) $(ACQ_TEST_DIR)/tb_acq_fft.sv >$(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

.PHONY: test-acq-fft
test-acq-fft: $(foreach n,256 512 1024,$(BUILD)/acq-fft/$(n)/Vtb_acq_fft)
	@set -e; for n in 256 512 1024; do \
		$(PYTHON) $(ACQ_TEST_DIR)/fft_vectors.py --acq-n $$n --out $(BUILD)/acq-fft/$$n; \
		$(BUILD)/acq-fft/$$n/Vtb_acq_fft +dir=$(BUILD)/acq-fft/$$n +verilator+rand+reset+2 +verilator+seed+3 \
			$(call cov_file,$(BUILD)/acq-fft/$$n/coverage.dat); \
	done

# Scene test: name, scene file, NUM_CH, ACQ_N, extra scene options, the test whose build it
# shares when it has the same parameters and frame count, and the folder of its coverage data
# when it is one scene of a larger test
define ACQ_SCENE_BUILD
$(BUILD)/$(1)/Vtb_acq: $(ACQ_RTL) $(ACQ_CHK) $(ACQ_TEST_DIR)/tb_acq.sv $(ACQ_TB_DUT)
	@mkdir -p $(BUILD)/$(1)
	@echo "building tb_acq with NUM_CH=$(3) ACQ_N=$(4)"
	@$(VERILATOR) $(ACQ_VFLAGS) --Mdir $(BUILD)/$(1) --top-module tb_acq -GNUM_CH=$(3) -GACQ_N=$(4) \
		-GFRAMES=$$(shell $(PYTHON) -c "import json;print(json.load(open('$(2)'))['frames'])") \
		$(ACQ_RTL) $(ACQ_CHK) $(ACQ_TEST_DIR)/tb_acq.sv >$(BUILD)/$(1)/build.log 2>&1 || \
		(cat $(BUILD)/$(1)/build.log; exit 1)
endef

define ACQ_SCENE_RULES
$(if $(6),,$(call ACQ_SCENE_BUILD,$(1),$(2),$(3),$(4)))

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(or $(6),$(1))/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_case.py --scene $(2) --acq-n $(4) --out $(BUILD)/$(1)/case $(5); \
		scene=$$$$?; \
		frames=$$$$($(PYTHON) -c "import json;print(json.load(open('$(2)'))['frames'])"); \
		$(BUILD)/acq-model/acq_model_run $(BUILD)/$(1)/case $(3) $(4) $$$$frames; \
		$(BUILD)/$(or $(6),$(1))/Vtb_acq +dir=$(BUILD)/$(1)/case +verilator+rand+reset+2 +verilator+seed+5 \
			$(call cov_file,$(or $(7),$(BUILD)/$(1))/coverage.dat); \
		rtl=$$$$?; \
		[ $$$$rtl = 0 ] || echo "  FAIL  RTL against both references"; \
		echo "$(1): scene $$$$([ $$$$scene = 0 ] && echo passed || echo failed), RTL against both references $$$$([ $$$$rtl = 0 ] && echo passed || echo failed)"; \
		[ $$$$scene = 0 ] && [ $$$$rtl = 0 ]
endef

$(eval $(call ACQ_SCENE_RULES,acq-512,$(ACQ_CASES)/acq_review32.json,32,512))
$(eval $(call ACQ_SCENE_RULES,acq-256,$(ACQ_CASES)/acq_review32.json,32,256))
$(eval $(call ACQ_SCENE_RULES,acq-1024,$(ACQ_CASES)/acq_review32.json,32,1024))
$(eval $(call ACQ_SCENE_RULES,acq-ch16-review,$(ACQ_CASES)/acq_review16.json,16,512))
# The 16-channel scenes share one build, so they run one after another in one test
.PHONY: test-acq-ch16
test-acq-ch16: $(BUILD)/acq-ch16-review/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(MAKE) --no-print-directory test-acq-ch16-review; review=$$?; \
		$(MAKE) --no-print-directory test-acq-disable; disable=$$?; \
		$(MAKE) --no-print-directory test-acq-reset; reset=$$?; \
		$(MAKE) --no-print-directory test-acq-reset-late; late=$$?; \
		$(MAKE) --no-print-directory test-acq-reset-hold; hold=$$?; \
		echo "acq-ch16: review scene $$([ $$review = 0 ] && echo passed || echo failed), disables $$([ $$disable = 0 ] && echo passed || echo failed), reset $$([ $$reset = 0 ] && echo passed || echo failed), reset after the releases $$([ $$late = 0 ] && echo passed || echo failed), reset during the hold $$([ $$hold = 0 ] && echo passed || echo failed)"; \
		[ $$review = 0 ] && [ $$disable = 0 ] && [ $$reset = 0 ] && [ $$late = 0 ] && [ $$hold = 0 ]

# Channel disables during a preamble and while a confirmation is held, one of them undone
# before the next sweep. Both held confirmations must be passed on at that sweep.
.PHONY: test-acq-disable
test-acq-disable: $(BUILD)/acq-ch16-review/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_case.py --scene $(ACQ_CASES)/acq_disable16.json --acq-n 512 \
		--out $(BUILD)/acq-disable/case && \
		$(BUILD)/acq-model/acq_model_run $(BUILD)/acq-disable/case 16 512 \
			$$($(PYTHON) -c "import json;print(json.load(open('$(ACQ_CASES)/acq_disable16.json'))['frames'])") && \
		$(BUILD)/acq-ch16-review/Vtb_acq +dir=$(BUILD)/acq-disable/case +verilator+rand+reset+2 +verilator+seed+9 \
			$(call cov_file,$(BUILD)/acq-ch16/disable/coverage.dat)

# Unit reset in the middle of the 16-channel review scene, which then restarts from frame 0
.PHONY: test-acq-reset
test-acq-reset: $(BUILD)/acq-ch16-review/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_case.py --scene $(ACQ_CASES)/acq_review16.json --acq-n 512 \
		--out $(BUILD)/acq-reset/case --report-only && \
		$(BUILD)/acq-model/acq_model_run $(BUILD)/acq-reset/case 16 512 \
			$$($(PYTHON) -c "import json;print(json.load(open('$(ACQ_CASES)/acq_review16.json'))['frames'])") && \
		$(BUILD)/acq-ch16-review/Vtb_acq +dir=$(BUILD)/acq-reset/case +reset_at=3000 +verilator+rand+reset+2 \
			+verilator+seed+11 $(call cov_file,$(BUILD)/acq-ch16/reset/coverage.dat)

# Unit reset at frame 8,000, after every confirmation of the scene has been released. The replayed
# scene must give the same confirmations again, because a reset forgets the last releases.
.PHONY: test-acq-reset-late
test-acq-reset-late: $(BUILD)/acq-ch16-review/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_case.py --scene $(ACQ_CASES)/acq_review16.json --acq-n 512 \
		--out $(BUILD)/acq-reset-late/case --report-only && \
		$(BUILD)/acq-model/acq_model_run $(BUILD)/acq-reset-late/case 16 512 \
			$$($(PYTHON) -c "import json;print(json.load(open('$(ACQ_CASES)/acq_review16.json'))['frames'])") && \
		$(BUILD)/acq-ch16-review/Vtb_acq +dir=$(BUILD)/acq-reset-late/case +reset_at=8000 \
			+verilator+rand+reset+2 +verilator+seed+13 $(call cov_file,$(BUILD)/acq-ch16/reset-late/coverage.dat)

# Unit reset at frame 6,300, while the confirmation of the burst between channels 15 and 0 is held.
# The replayed scene must give every confirmation once, so nothing held may outlive the reset.
.PHONY: test-acq-reset-hold
test-acq-reset-hold: $(BUILD)/acq-ch16-review/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_case.py --scene $(ACQ_CASES)/acq_review16.json --acq-n 512 \
		--out $(BUILD)/acq-reset-hold/case --report-only && \
		$(BUILD)/acq-model/acq_model_run $(BUILD)/acq-reset-hold/case 16 512 \
			$$($(PYTHON) -c "import json;print(json.load(open('$(ACQ_CASES)/acq_review16.json'))['frames'])") && \
		$(BUILD)/acq-ch16-review/Vtb_acq +dir=$(BUILD)/acq-reset-hold/case +reset_at=6300 \
			+verilator+rand+reset+2 +verilator+seed+17 $(call cov_file,$(BUILD)/acq-ch16/reset-hold/coverage.dat)

# Acquisition across the 32-bit frame wrap on the 16-channel build, whose 8,400 frames the scene keeps.
# The frames count from 2^32 - 7,168, so the burst at the centre of channel 0 has t_sync 20 frames
# after the wrap.
UNIT_TESTS += acq-wrap

.PHONY: test-acq-wrap
test-acq-wrap: $(BUILD)/acq-ch16-review/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_case.py --scene $(ACQ_CASES)/acq_wrap16.json --acq-n 512 \
		--out $(BUILD)/acq-wrap/case && \
		$(BUILD)/acq-model/acq_model_run $(BUILD)/acq-wrap/case 16 512 \
			$$($(PYTHON) -c "import json;print(json.load(open('$(ACQ_CASES)/acq_wrap16.json'))['frames'])") && \
		$(BUILD)/acq-ch16-review/Vtb_acq +dir=$(BUILD)/acq-wrap/case +frame_base=FFFFE400 \
			+verilator+rand+reset+2 +verilator+seed+15 $(call cov_file,$(BUILD)/acq-wrap/coverage.dat)

# Strong bursts whose bins noise or a lone up-chirp took before their preambles, on one 16-channel
# build at ACQ_N = 256: a lone chirp three chirps ahead of a 15 dB burst on the same carrier on four
# channels beside two bursts alone, and bursts of 10 to 20 dB after 4,000 to 9,500 frames of noise.
# Every burst must be confirmed at its t_sync with its offset within a quarter bin.
UNIT_TESTS += acq-entry

$(eval $(call ACQ_SCENE_RULES,acq-lone,$(ACQ_CASES)/acq_lone16.json,16,256))

.PHONY: test-acq-late test-acq-entry
test-acq-late: $(BUILD)/acq-lone/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_case.py --scene $(ACQ_CASES)/acq_late16.json --acq-n 256 \
		--out $(BUILD)/acq-late/case && \
		$(BUILD)/acq-model/acq_model_run $(BUILD)/acq-late/case 16 256 \
			$$($(PYTHON) -c "import json;print(json.load(open('$(ACQ_CASES)/acq_late16.json'))['frames'])") && \
		$(BUILD)/acq-lone/Vtb_acq +dir=$(BUILD)/acq-late/case +verilator+rand+reset+2 +verilator+seed+19 \
			$(call cov_file,$(BUILD)/acq-entry/late/coverage.dat)

test-acq-entry: $(BUILD)/acq-lone/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(MAKE) --no-print-directory test-acq-lone; lone=$$?; \
		$(MAKE) --no-print-directory test-acq-late; late=$$?; \
		echo "acq-entry: lone chirps ahead $$([ $$lone = 0 ] && echo passed || echo failed), bursts after noise $$([ $$late = 0 ] && echo passed || echo failed)"; \
		[ $$lone = 0 ] && [ $$late = 0 ]

$(eval $(call ACQ_SCENE_RULES,acq-lowsnr,$(ACQ_CASES)/acq_lowsnr16.json,16,512,--report-only))

# Pairs of strong bursts two channels apart at nearly one offset and t_sync, the stronger 6 to 10 dB
# above the weaker. The channel between them sees the stronger one's alias 320 kHz from the weaker
# burst, and both bursts must be confirmed on their own channels. The scenes keep the frame counts of
# the review scenes, so they run on those builds.
UNIT_TESTS += acq-alias

$(eval $(call ACQ_SCENE_RULES,acq-alias-512,$(ACQ_CASES)/acq_alias32.json,32,512,,acq-512,$(BUILD)/acq-alias/512))
$(eval $(call ACQ_SCENE_RULES,acq-alias-1024,$(ACQ_CASES)/acq_alias32_1024.json,32,1024,,acq-1024,$(BUILD)/acq-alias/1024))
$(eval $(call ACQ_SCENE_RULES,acq-alias-ch16,$(ACQ_CASES)/acq_alias16.json,16,512,,acq-ch16-review,$(BUILD)/acq-alias/ch16))

.PHONY: test-acq-alias
test-acq-alias: $(BUILD)/acq-512/Vtb_acq $(BUILD)/acq-1024/Vtb_acq $(BUILD)/acq-ch16-review/Vtb_acq \
		$(BUILD)/acq-model/acq_model_run
	@$(MAKE) --no-print-directory test-acq-alias-512; at512=$$?; \
		$(MAKE) --no-print-directory test-acq-alias-1024; at1024=$$?; \
		$(MAKE) --no-print-directory test-acq-alias-ch16; ch16=$$?; \
		echo "acq-alias: 32 channels at ACQ_N 512 $$([ $$at512 = 0 ] && echo passed || echo failed), at 1024 $$([ $$at1024 = 0 ] && echo passed || echo failed), 16 channels at 512 $$([ $$ch16 = 0 ] && echo passed || echo failed)"; \
		[ $$at512 = 0 ] && [ $$at1024 = 0 ] && [ $$ch16 = 0 ]

# Five pairs of 160 ksym/s bursts two channels apart, the lower one at +3,401 Hz and 16.9 dB Es/N0,
# the upper one at +2,187 Hz, 15.8 frames later and 8 dB stronger. The channel between them confirms
# the upper burst half a chirp early with balanced peaks, 160 kHz from the lower burst. That image
# loses to the upper burst through its other offset and must neither be released nor suppress the
# lower burst. The scenes keep the frame count of the review scene, so they run on its builds.
UNIT_TESTS += acq-shadow

$(eval $(call ACQ_SCENE_RULES,acq-shadow-512,$(ACQ_CASES)/acq_shadow32.json,32,512,,acq-512,$(BUILD)/acq-shadow/512))
$(eval $(call ACQ_SCENE_RULES,acq-shadow-1024,$(ACQ_CASES)/acq_shadow32_1024.json,32,1024,,acq-1024,$(BUILD)/acq-shadow/1024))

.PHONY: test-acq-shadow
test-acq-shadow: $(BUILD)/acq-512/Vtb_acq $(BUILD)/acq-1024/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(MAKE) --no-print-directory test-acq-shadow-512; at512=$$?; \
		$(MAKE) --no-print-directory test-acq-shadow-1024; at1024=$$?; \
		echo "acq-shadow: ACQ_N 512 $$([ $$at512 = 0 ] && echo passed || echo failed), ACQ_N 1024 $$([ $$at1024 = 0 ] && echo passed || echo failed)"; \
		[ $$at512 = 0 ] && [ $$at1024 = 0 ]

# Three cases of the release rules on 16 channels, each on four channels of its own. A centred burst
# lies 320 kHz above a stronger one and 40 frames ahead of it, with its alias on the channel beyond.
# A balanced burst at +150 kHz with s0 = N/2 has a centred burst on the channel below, 160 kHz from
# its other offset and about half a chirp away, stronger and later at ACQ_N 512, as strong and
# earlier at ACQ_N 1024. A balanced burst at +150 kHz has a stronger burst 640 kHz below it and
# 60 frames later. The scene at ACQ_N 1024 holds the second case alone. The scene at ACQ_N 512
# keeps the frame count of the 16-channel review scene, so it runs on that build.
UNIT_TESTS += acq-release-review

$(eval $(call ACQ_SCENE_RULES,acq-release-review-512,$(ACQ_CASES)/acq_release_review16.json,16,512,,acq-ch16-review,$(BUILD)/acq-release-review/512))
$(eval $(call ACQ_SCENE_RULES,acq-release-review-1024,$(ACQ_CASES)/acq_release_review16_1024.json,16,1024,,,$(BUILD)/acq-release-review/1024))

.PHONY: test-acq-release-review
test-acq-release-review: $(BUILD)/acq-ch16-review/Vtb_acq $(BUILD)/acq-release-review-1024/Vtb_acq \
		$(BUILD)/acq-model/acq_model_run
	@$(MAKE) --no-print-directory test-acq-release-review-512; at512=$$?; \
		$(MAKE) --no-print-directory test-acq-release-review-1024; at1024=$$?; \
		echo "acq-release-review: ACQ_N 512 $$([ $$at512 = 0 ] && echo passed || echo failed), ACQ_N 1024 $$([ $$at1024 = 0 ] && echo passed || echo failed)"; \
		[ $$at512 = 0 ] && [ $$at1024 = 0 ]

# Three pairs of 15 dB bursts on neighbouring channels 320 kHz apart at nearly one t_sync. Every burst
# is real, so all six must be confirmed.
UNIT_TESTS += acq-neighbours

$(eval $(call ACQ_SCENE_RULES,acq-neighbours,$(ACQ_CASES)/acq_neighbours16.json,16,512,,acq-ch16-review))

# Strong bursts at every symbol rate and roll-off, each with its whole payload, at the centre and
# both edges of channels
$(eval $(call ACQ_SCENE_RULES,acq-strong,$(ACQ_CASES)/acq_strong32.json,32,512))

# Preambles half a chirp off the reference at M = 1024, so that every window splits each chirp
# into equal halves, at offsets 0 and +/-160 kHz. The scene has as many frames as the review
# scene, so it runs on the acq-1024 build.
$(eval $(call ACQ_SCENE_RULES,acq-split,$(ACQ_CASES)/acq_split32.json,32,1024,,acq-1024))

# Strong bursts at M = 1024 whose preambles start at phases across the reference period, most of
# them 0.35 to 0.45 and 0.55 to 0.65 chirp in, within +/-48 kHz of even channels. The odd channels
# are disabled, so that only the owners confirm.
UNIT_TESTS += acq-phase
$(eval $(call ACQ_SCENE_RULES,acq-phase,$(ACQ_CASES)/acq_phase32.json,32,1024))

# Strong bursts at M = 1024 whose preambles start 0.78 to 0.87 chirp into the reference period, with
# tone B between two bins, on the even channels alone. The crossing window then reads high. The
# scene has as many frames as the phase scene, so it runs on the acq-phase build.
UNIT_TESTS += acq-crossing
ACQ_CROSSING_SCENE := $(BUILD)/acq-crossing/scene.json

$(ACQ_CROSSING_SCENE): $(ACQ_TEST_DIR)/acq_crossing.py
	@mkdir -p $(@D)
	@$(PYTHON) $< --out $@

test-acq-crossing: $(ACQ_CROSSING_SCENE)
$(eval $(call ACQ_SCENE_RULES,acq-crossing,$(ACQ_CROSSING_SCENE),32,1024,,acq-phase))

# Strong bursts at M = 1024 whose preambles start 0.70 to 0.80 and 0.93 to 1.0 chirp into the
# reference period, within +/-46 kHz of the even channels alone. The scene has as many frames as the
# phase scene, so it runs on the acq-phase build.
UNIT_TESTS += acq-phase-late
$(eval $(call ACQ_SCENE_RULES,acq-phase-late,$(ACQ_CASES)/acq_phase_late32.json,32,1024,,acq-phase))

# Design review cases 37, 38 and 40 on the acq-strong build (32 channels, ACQ_N = 512, 38,400
# frames). Each scene has four rounds 9,216 frames apart on channels four apart, so that bursts of
# different channels or rounds do not meet. The shared-bin scene holds 32 pairs of bursts on one
# channel, the later one 80 frames after the earlier and 50 kHz above it, so that their up tones
# share a folded bin, 16 pairs at 14 dB and 16 at -12 dB. The two edge scenes hold 32 bursts each
# at -12 dB, at +/-150, +/-160, +/-170 and +/-200 kHz from a centre, each offset at start phases
# 0, 128, 256 and 384 frames into the reference period, which is also the phase of t_sync. The
# second edge scene moves the bursts two channels up and draws other noise. The repeat scene holds
# 32 pairs of -12 dB bursts at one offset within 45 kHz of a centre, whose starts lie 512 frames
# apart in 16 pairs and 1,024 in the others. Every burst must be confirmed once at its own channel,
# t_sync and offset, and nothing else.
UNIT_TESTS += acq-review-cases

$(eval $(call ACQ_SCENE_RULES,acq-shared-bin,$(ACQ_CASES)/acq_shared_bin32.json,32,512,,acq-strong,$(BUILD)/acq-review-cases/shared-bin))
$(eval $(call ACQ_SCENE_RULES,acq-edge-lowsnr,$(ACQ_CASES)/acq_edge_lowsnr32.json,32,512,,acq-strong,$(BUILD)/acq-review-cases/edge-lowsnr))
$(eval $(call ACQ_SCENE_RULES,acq-edge-lowsnr-b,$(ACQ_CASES)/acq_edge_lowsnr32_b.json,32,512,,acq-strong,$(BUILD)/acq-review-cases/edge-lowsnr-b))
$(eval $(call ACQ_SCENE_RULES,acq-repeat,$(ACQ_CASES)/acq_repeat32.json,32,512,,acq-strong,$(BUILD)/acq-review-cases/repeat))

.PHONY: test-acq-review-cases
test-acq-review-cases: $(BUILD)/acq-strong/Vtb_acq $(BUILD)/acq-model/acq_model_run
	@$(MAKE) --no-print-directory test-acq-shared-bin; shared=$$?; \
		$(MAKE) --no-print-directory test-acq-edge-lowsnr; edge=$$?; \
		$(MAKE) --no-print-directory test-acq-edge-lowsnr-b; edge_b=$$?; \
		$(MAKE) --no-print-directory test-acq-repeat; repeat=$$?; \
		echo "acq-review-cases: shared up bin $$([ $$shared = 0 ] && echo passed || echo failed), edge bursts at -12 dB $$([ $$edge = 0 ] && echo passed || echo failed), moved up two channels $$([ $$edge_b = 0 ] && echo passed || echo failed), repeated bursts $$([ $$repeat = 0 ] && echo passed || echo failed)"; \
		[ $$shared = 0 ] && [ $$edge = 0 ] && [ $$edge_b = 0 ] && [ $$repeat = 0 ]

# Full load: two bursts near -80 and +80 kHz on every channel at once, in rounds staggered between
# neighbours, started together with small offset shifts, at one t_sync and half a chirp apart, at
# 12 dB and -6 dB
ACQ_BUSY_SCENE := $(BUILD)/acq-busy/scene.json

$(ACQ_BUSY_SCENE): $(ACQ_TEST_DIR)/acq_busy.py
	@mkdir -p $(@D)
	@$(PYTHON) $< --out $@

$(BUILD)/acq-busy/Vtb_acq: $(ACQ_BUSY_SCENE)
$(eval $(call ACQ_SCENE_RULES,acq-busy,$(ACQ_BUSY_SCENE),32,512,--match-freq))

# Detection and false alarms at -12 dB on the RTL: 2,000 preambles on the 32 channels of one build,
# then scored against the scene and compared with the reference model
ACQ_DETECT := $(BUILD)/acq-detect
ACQ_DETECT_PREAMBLES ?= 2000
ACQ_DETECT_WINDOWS ?= 10000
ACQ_DETECT_CASE := $(ACQ_DETECT)/case-$(ACQ_DETECT_PREAMBLES)-$(ACQ_DETECT_WINDOWS)

# The clock comes from C++ rather than a delay, which runs the long simulation faster
$(ACQ_DETECT)/Vtb_acq_detect: $(ACQ_RTL) $(ACQ_CHK) $(ACQ_TEST_DIR)/tb_acq_detect.sv $(ACQ_TB_DUT) \
		$(ACQ_TEST_DIR)/acq_detect_main.cpp
	@mkdir -p $(@D)
	@echo "building tb_acq_detect with NUM_CH=32 ACQ_N=512"
	@$(VERILATOR) --cc --exe --build --assert -O3 -j $(JOBS) --x-assign fast --x-initial unique \
		-Wno-fatal -Wno-lint -Wno-style $(RTL_INC) -I$(ACQ_TEST_DIR) $(VL_OPT_LONG) $(COV_VFLAGS) --Mdir $(@D) \
		--top-module tb_acq_detect \
		-GNUM_CH=32 -GACQ_N=512 $(ACQ_RTL) $(ACQ_CHK) $(ACQ_TEST_DIR)/tb_acq_detect.sv \
		$(ACQ_TEST_DIR)/acq_detect_main.cpp >$(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(ACQ_DETECT_CASE)/frames.txt: $(ACQ_TEST_DIR)/acq_detect.py $(ACQ_TEST_DIR)/acq_case.py $(ACQ_TEST_DIR)/acq_scene.py
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_detect.py scene --out $(@D) --preambles $(ACQ_DETECT_PREAMBLES) \
		--windows $(ACQ_DETECT_WINDOWS)

.PHONY: test-acq-measure acq-measure-full
test-acq-measure: $(ACQ_DETECT)/Vtb_acq_detect $(BUILD)/acq-model/acq_model_run $(ACQ_DETECT_CASE)/frames.txt
	@set -e; frames=$$(cat $(ACQ_DETECT_CASE)/frames.txt); \
		echo "acq-measure: reference model over $$frames frames"; \
		$(BUILD)/acq-model/acq_model_run $(ACQ_DETECT_CASE) 32 512 $$frames; \
		echo "acq-measure: RTL over $$frames frames"; \
		$(ACQ_DETECT)/Vtb_acq_detect +dir=$(ACQ_DETECT_CASE) +frames=$$frames \
			+verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,$(BUILD)/acq-measure/coverage.dat); \
		cat $(ACQ_DETECT_CASE)/rtl.head $(ACQ_DETECT_CASE)/rtl.body >$(ACQ_DETECT_CASE)/rtl.txt; \
		$(PYTHON) $(ACQ_TEST_DIR)/acq_detect.py score --out $(ACQ_DETECT_CASE)

# The same count in the reference model alone, at any ACQ_N (ACQ_MEASURE_N, 1024 unless given) and
# input level (ACQ_MEASURE_GAIN in dB against that of test-acq-measure, 0 unless given)
ACQ_MEASURE_N ?= 1024
ACQ_MEASURE_GAIN ?= 0
ACQ_MODEL_MEASURE := $(BUILD)/acq-measure-model/$(ACQ_MEASURE_N)$(if $(filter-out 0,$(ACQ_MEASURE_GAIN)),_$(ACQ_MEASURE_GAIN)dB)

.PHONY: acq-measure-model
acq-measure-model: $(BUILD)/acq-model/acq_model_run
	@set -e; $(PYTHON) $(ACQ_TEST_DIR)/acq_detect.py scene --out $(ACQ_MODEL_MEASURE) --acq-n $(ACQ_MEASURE_N) \
		--gain $(ACQ_MEASURE_GAIN) --preambles $(ACQ_DETECT_PREAMBLES) --windows $(ACQ_DETECT_WINDOWS); \
		frames=$$(cat $(ACQ_MODEL_MEASURE)/frames.txt); \
		echo "acq-measure-model: reference model at ACQ_N = $(ACQ_MEASURE_N) over $$frames frames"; \
		$(BUILD)/acq-model/acq_model_run $(ACQ_MODEL_MEASURE) 32 $(ACQ_MEASURE_N) $$frames; \
		$(PYTHON) $(ACQ_TEST_DIR)/acq_detect.py score --out $(ACQ_MODEL_MEASURE) --model-only

# The same count in the chapter's Python reference, one preamble at a time
acq-measure-full:
	@$(PYTHON) $(ACQ_TEST_DIR)/acq_measure.py --acq-n 512 --preambles 2000 --windows 10000 \
		--jobs $(JOBS) --enforce

# Strong isolated bursts in the reference model behind its filter bank: bursts of 10 to 20 dB within
# 45 kHz of the centres of every other channel, t_sync from frame 9,000 to 12,000 after noise alone,
# at each NUM_CH:ACQ_N:prototype of ACQ_STRONG_CONFIGS. Each configuration is scored on its own
# and the run does not fail on misses.
ACQ_STRONG_BURSTS ?= 2000
ACQ_STRONG_CONFIGS ?= $(foreach ch,16 32,$(foreach n,256 512 1024,$(foreach p,0 1,$(ch):$(n):$(p))))
ACQ_STRONG := $(BUILD)/acq-strong-model

$(BUILD)/acq-model/acq_strong_run: $(ACQ_TEST_DIR)/acq_strong_run.c $(ACQ_TEST_DIR)/acq_conf_file.h $(PLK_MODEL_LIB)
	@mkdir -p $(@D)
	@gcc $(PLK_MODEL_CFLAGS) $< $(PLK_MODEL_LIB) -lm -o $@

.PHONY: acq-strong-model
acq-strong-model: $(BUILD)/acq-model/acq_strong_run
	@set -e; for config in $(ACQ_STRONG_CONFIGS); do \
		set -- $$(echo $$config | tr : ' '); \
		$(PYTHON) $(ACQ_TEST_DIR)/acq_strong.py --runner $< --out $(ACQ_STRONG)/$$1-$$2-$$3 \
			--num-ch $$1 --acq-n $$2 --prototype $$3 --bursts $(ACQ_STRONG_BURSTS); \
	done; \
	echo "acq-strong-model: summary"; \
	for config in $(ACQ_STRONG_CONFIGS); do \
		set -- $$(echo $$config | tr : ' '); head -2 $(ACQ_STRONG)/$$1-$$2-$$3/summary.txt; \
	done
