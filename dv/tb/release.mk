# Disables and full candidate tables around acquisition release
UNIT_TESTS += tb-held-disable tb-neighbour-disable tb-neighbour-full

.PHONY: test-tb-held-disable test-tb-neighbour-disable test-tb-neighbour-full

test-tb-held-disable: tb-build-fast
	@$(TB_RUN) fast:held_disable:101:20000000

test-tb-neighbour-disable: tb-build-fast
	@$(TB_RUN) fast:neighbour_disable:102:24000000

test-tb-neighbour-full: tb-build-fast
	@$(TB_RUN) fast:neighbour_full:103:16000000
