# Top-level testbench

TB_DIR := $(ROOT)/dv/tb
TB_OUT := $(BUILD)/tb
TB_CONFIGS := fast default ctx32_acq1024 ch16 ch16_acq1024

# Cover the NUM_CTX and ACQ_N values that neither fast nor default has, at 32
# and 16 channels
PARAMS_ctx32_acq1024 := NUM_CTX=32 ACQ_N=1024
PARAMS_ch16_acq1024 := NUM_CH=16 NUM_CTX=32 ACQ_N=1024
TB_BUILD_JOBS ?= 4

# Each checker file binds itself to its unit
TB_CHECKERS := $(sort $(wildcard $(ROOT)/dv/checkers/*.sv))

TB_SRCS := $(ROOT)/dv/model/dpi/plk_model_pkg.sv \
	$(TB_DIR)/plk_tb_log_pkg.sv \
	$(TB_DIR)/plk_rst_if.sv \
	$(TB_DIR)/plk_in_if.sv \
	$(TB_DIR)/plk_out_if.sv \
	$(TB_DIR)/plk_apb_if.sv \
	$(TB_DIR)/plk_probe_if.sv \
	$(TB_DIR)/plk_tb_pkg.sv \
	$(TB_CHECKERS) \
	$(TB_DIR)/plk_tb_top.sv
TB_DEPS := $(TB_SRCS) $(wildcard $(TB_DIR)/*.svh) $(wildcard $(RTL_FLIST)) \
	$(wildcard $(RTL_DIR)/*.v $(RTL_DIR)/common/*.v $(RTL_DIR)/include/*.vh)

# The reference model is compiled on its own, as C
TB_MODEL_SRCS := $(filter-out %_main.c,$(wildcard $(ROOT)/dv/model/*.c))
TB_MODEL_LIB := $(TB_OUT)/model/libplkmodel.a

TB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --build-jobs $(TB_BUILD_JOBS) \
	--top-module plk_tb_top $(RTL_INC) -I$(TB_DIR) $(COV_VFLAGS)

# The ch16 build runs one scene only, so it compiles at -O1, which takes 40 % less
# build time and runs that scene as fast as -O2. The ch16_acq1024 build also
# runs one scene and compiles at the same level.
TB_OPT := -CFLAGS -O2
TB_OPT_ch16 := $(VL_OPT_UNIT)
TB_OPT_ch16_acq1024 := $(VL_OPT_UNIT)

.PHONY: tb-build $(addprefix tb-build-,$(TB_CONFIGS))

$(TB_MODEL_LIB): $(TB_MODEL_SRCS) $(wildcard $(ROOT)/dv/model/*.h)
	@mkdir -p $(TB_OUT)/model
	@cd $(TB_OUT)/model && gcc -O2 -std=c11 -I$(ROOT)/dv/model -c $(TB_MODEL_SRCS) && \
		rm -f $@ && ar rcs $@ $(notdir $(TB_MODEL_SRCS:.c=.o))

$(TB_OUT)/%/Vplk_tb_top: $(TB_DEPS) $(TB_MODEL_LIB)
	@echo "tb: building the $* configuration"
	@$(VERILATOR) $(TB_VFLAGS) $(or $(TB_OPT_$*),$(TB_OPT)) $(addprefix -G,$(PARAMS_$*)) --Mdir $(TB_OUT)/$* \
		-F $(RTL_FLIST) $(TB_SRCS) -LDFLAGS "$(TB_MODEL_LIB) -lm" > $(TB_OUT)/$*.build.log 2>&1 || \
		{ tail -30 $(TB_OUT)/$*.build.log; exit 1; }

# Builds are serialized per configuration because tests share them
$(addprefix tb-build-,$(TB_CONFIGS)): tb-build-%:
	@mkdir -p $(TB_OUT)
	@flock $(TB_OUT)/model.lock $(MAKE) --no-print-directory $(TB_MODEL_LIB)
	@flock $(TB_OUT)/$*.lock $(MAKE) --no-print-directory $(TB_OUT)/$*/Vplk_tb_top

tb-build: $(addprefix tb-build-,$(TB_CONFIGS))

# Scenarios: configuration, test name, seed, cycle limit
TB_RUN := $(TB_DIR)/plk_tb_run.sh $(TB_OUT)

# Write each scenario's coverage data below the folder of the test that runs it
test-tb-%: export TB_COV_DIR = $(if $(COV_VFLAGS),$(BUILD)/$(@:test-%=%))

UNIT_TESTS += tb-regs tb-reset tb-burst-fast tb-burst-default tb-commit tb-review

.PHONY: test-tb-regs test-tb-reset test-tb-burst-fast test-tb-burst-default test-tb-commit test-tb-review

test-tb-regs: tb-build-fast
	@$(TB_RUN) fast:regs:11:4000000

test-tb-reset: tb-build-fast
	@$(TB_RUN) fast:reset:12:2000000 fast:reset_traffic:13:12000000

test-tb-burst-fast: tb-build-fast
	@$(TB_RUN) fast:burst:21:12000000 fast:burst:22:12000000

test-tb-burst-default: tb-build-default
	@$(TB_RUN) default:burst:31:12000000

test-tb-commit: tb-build-fast
	@$(TB_RUN) fast:commit:41:16000000

test-tb-review: tb-build-fast
	@$(TB_RUN) fast:review_readout:51:16000000 fast:review_early:52:12000000 \
		fast:review_swaps:53:12000000 fast:review_overrun:54:12000000 fast:review_loads:55:24000000

# Corner cases: build matrix, counters, full contexts, meeting requests, swaps,
# disables and random resets
UNIT_TESTS += tb-matrix tb-counters tb-full tb-meet tb-swaps tb-disable tb-reset-random

.PHONY: test-tb-matrix test-tb-counters test-tb-full test-tb-meet test-tb-swaps test-tb-disable \
	test-tb-reset-random

test-tb-matrix: tb-build-fast tb-build-default tb-build-ctx32_acq1024
	@$(TB_RUN) fast:matrix:61:16000000 default:matrix:62:16000000 ctx32_acq1024:matrix:63:20000000

test-tb-counters: tb-build-fast
	@$(TB_RUN) fast:counters:64:16000000

test-tb-full: tb-build-fast tb-build-default
	@$(TB_RUN) fast:full:65:16000000 default:full:66:24000000

test-tb-meet: tb-build-fast
	@$(TB_RUN) fast:meet:67:24000000

test-tb-swaps: tb-build-fast
	@$(TB_RUN) fast:swaps:68:16000000

test-tb-disable: tb-build-fast
	@$(TB_RUN) fast:disable:69:16000000

test-tb-reset-random: tb-build-fast
	@$(TB_RUN) fast:reset_random:71:24000000 fast:reset_random:72:24000000

# Demodulation chain cases at the top level
UNIT_TESTS += tb-chain

.PHONY: test-tb-chain

test-tb-chain: tb-build-fast
	@$(TB_RUN) fast:chain_corners:61:24000000

# Input flood with t_sync frames past the first 16 pending frame ends
UNIT_TESTS += tb-flood

.PHONY: test-tb-flood

test-tb-flood: tb-build-fast
	@$(TB_RUN) fast:flood:75:16000000

# Acquisition at channel edges and across the wrap between the last channel and channel 0
UNIT_TESTS += tb-acq-edge

.PHONY: test-tb-acq-edge

test-tb-acq-edge: tb-build-fast
	@$(TB_RUN) fast:acq_edge:81:40000000

# The same bursts on the default build
UNIT_TESTS += tb-acq-edge-default

.PHONY: test-tb-acq-edge-default

test-tb-acq-edge-default: tb-build-default
	@$(TB_RUN) default:acq_edge:82:40000000

# Strong isolated bursts: after a lone up-chirp on the same carrier, after more
# than 9,000 frames of noise, and at ACQ_N 1024 with preambles about 0.4 and
# 0.6 chirp into the reference period. The noise of seeds 1331 and 17 reaches
# the entry and balance cases that lose such bursts, which most seeds of the
# same scenes never reach.
UNIT_TESTS += tb-acq-chirp tb-acq-chirp-default tb-acq-after-noise tb-acq-split-phase

.PHONY: test-tb-acq-chirp test-tb-acq-chirp-default test-tb-acq-after-noise \
	test-tb-acq-split-phase

test-tb-acq-chirp: tb-build-fast
	@$(TB_RUN) fast:acq_lone_chirp:111:8000000

test-tb-acq-chirp-default: tb-build-default
	@$(TB_RUN) default:acq_lone_chirp:112:8000000

test-tb-acq-after-noise: tb-build-fast
	@$(TB_RUN) fast:acq_after_noise:1331:9000000

test-tb-acq-split-phase: tb-build-ctx32_acq1024
	@$(TB_RUN) ctx32_acq1024:acq_split_phase:17:8000000

# Ring truncation needs more running contexts than chain tokens per frame,
# which only 16 channels with 64 contexts and input above the rated rate give
UNIT_TESTS += tb-ring-trunc

.PHONY: test-tb-ring-trunc

test-tb-ring-trunc: tb-build-ch16
	@$(TB_RUN) ch16:ring_trunc:73:30000000

# Strong bursts that acquisition must not lose to a neighbour's view of another
# burst or of themselves: pairs two channels apart at nearly one offset and
# t_sync, bursts alone on every other channel at random offsets, t_sync and
# carrier phases after noise, and 20 ksym/s bursts that start late in the
# reference period at ACQ_N 1024. Each seed gives the scene's offsets, times
# and phases as well as its noise. In the pair scenes of seeds 5 and 4 the
# channel between two bursts confirms the stronger one's alias beside the
# weaker one. The noise of seed 197 gives the neighbour above channel 1 a
# half-chirp image of its burst, and that of seed 694 the neighbour above
# channel 24 an alias of its burst. Seeds 54 and 56 start a preamble less than
# 22 frames before the end of a reference period, at -19 and +13 kHz. The fixed
# pair of channels 13 and 15 gives channel 14 a balanced confirmation of the
# stronger burst half a chirp early, whose alias lies beside the weaker one.
UNIT_TESTS += tb-acq-pairs tb-acq-pairs-1024 tb-acq-pairs-ch16 tb-acq-pair-image \
	tb-acq-pair-image-1024 tb-acq-lone-random tb-acq-lone-random-default tb-acq-late-phase

.PHONY: test-tb-acq-pairs test-tb-acq-pairs-1024 test-tb-acq-pairs-ch16 \
	test-tb-acq-pair-image test-tb-acq-pair-image-1024 test-tb-acq-lone-random \
	test-tb-acq-lone-random-default test-tb-acq-late-phase

test-tb-acq-pairs: tb-build-default
	@$(TB_RUN) default:acq_pairs:5:9000000

test-tb-acq-pairs-1024: tb-build-ctx32_acq1024
	@$(TB_RUN) ctx32_acq1024:acq_pairs:4:9000000

test-tb-acq-pairs-ch16: tb-build-ch16
	@$(TB_RUN) ch16:acq_pairs:5:6000000

test-tb-acq-pair-image: tb-build-default
	@$(TB_RUN) default:acq_pair_image:1:7000000

test-tb-acq-pair-image-1024: tb-build-ctx32_acq1024
	@$(TB_RUN) ctx32_acq1024:acq_pair_image:1:7000000

test-tb-acq-lone-random: tb-build-fast
	@$(TB_RUN) fast:acq_lone_random:197:9000000

test-tb-acq-lone-random-default: tb-build-default
	@$(TB_RUN) default:acq_lone_random:694:12000000

test-tb-acq-late-phase: tb-build-ctx32_acq1024
	@$(TB_RUN) ctx32_acq1024:acq_late_phase:54:12000000 ctx32_acq1024:acq_late_phase:56:12000000

# The pair scene at 16 channels and ACQ_N 1024 with a second round of fixed
# pairs, whose middle channels see the stronger burst's alias 2.4 kHz from the
# weaker one, and 20 ksym/s bursts whose start phases are spread over 0.70 to
# 0.80 and 0.93 to 1.0 chirp into the reference period at offsets spread over
# +/-45 kHz. Two of the latter start about 15 frames before the end of the
# period at offsets where the fine offset needs the pair sums.
UNIT_TESTS += tb-acq-pairs-ch16-1024 tb-acq-late-phase-wide

.PHONY: test-tb-acq-pairs-ch16-1024 test-tb-acq-late-phase-wide

test-tb-acq-pairs-ch16-1024: tb-build-ch16_acq1024
	@$(TB_RUN) ch16_acq1024:acq_pairs_alias:1:12000000

test-tb-acq-late-phase-wide: tb-build-ctx32_acq1024
	@$(TB_RUN) ctx32_acq1024:acq_late_phase_wide:1:12000000
