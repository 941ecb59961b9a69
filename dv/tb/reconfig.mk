# Commits and swaps under traffic, and the bystander compare against a run without the commits
UNIT_TESTS += tb-reconfig

# A channel takes one commit per HOLD_FRAMES, so 500 commits in one scene would
# take 120,000 frames. Four scenes of 125 commits and 5 swaps run side by side.
RECONFIG_SEEDS := 92 93 94 95
RECONFIG_LOGS := $(foreach seed,$(RECONFIG_SEEDS),\
	$(TB_OUT)/default/reconfig.$(seed).log $(TB_OUT)/default/reconfig_compare.$(seed).log)

# Sum the figures of the commit runs and the compares
RECONFIG_TOTALS := \
	/^\[reconfig\] commit run: [0-9]+ commits,/ { \
		commits += $$4; refused += $$6; swaps += $$9; \
		equal += $$11; records += $$13; crossed += $$19; scenes++ } \
	/^\[reconfig\] [0-9]+ of [0-9]+ bystander records identical/ { same += $$2; bystanders += $$4 } \
	END { printf "reconfig: %d scenes, %d commits, %d refused commits, %d swaps, ", \
		scenes, commits, refused, swaps; \
	printf "%d of %d records equal to the model, %d config-crossed records, ", \
		equal, records, crossed; \
	printf "%d of %d bystander records identical\n", same, bystanders }

.PHONY: test-tb-reconfig

# The compare reads the record files of both runs, and runs even when one of them fails
test-tb-reconfig: tb-build-default
	@$(TB_RUN) $(foreach seed,$(RECONFIG_SEEDS),\
		default:reconfig:$(seed):30000000 default:reconfig_quiet:$(seed):30000000); \
		status=$$?; \
		$(TB_RUN) $(foreach seed,$(RECONFIG_SEEDS),default:reconfig_compare:$(seed):100000) || status=1; \
		cat $(RECONFIG_LOGS) 2>/dev/null | awk '$(RECONFIG_TOTALS)'; \
		exit $$status
