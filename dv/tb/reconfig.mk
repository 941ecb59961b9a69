# Commits and swaps under traffic, and the bystander compare against a run without the commits
UNIT_TESTS += tb-reconfig

.PHONY: test-tb-reconfig

# The compare reads the record files of both runs, and runs even when one of them fails
test-tb-reconfig: tb-build-default
	@$(TB_RUN) default:reconfig:92:90000000 default:reconfig_quiet:92:90000000; \
		status=$$?; $(TB_RUN) default:reconfig_compare:92:100000 && exit $$status
