# Capacity: every channel busy at 160 ksym/s with the output half stalled
UNIT_TESTS += tb-capacity

.PHONY: test-tb-capacity

test-tb-capacity: tb-build-default
	@$(TB_RUN) default:capacity:91:16000000
