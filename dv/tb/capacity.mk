# Capacity: every channel busy at 160 ksym/s with the output half stalled
UNIT_TESTS += tb-capacity

.PHONY: test-tb-capacity

# The aligned scene starts every preamble at one frame with neighbours exactly 320 kHz apart
test-tb-capacity: tb-build-default
	@$(TB_RUN) default:capacity:91:16000000 default:capacity_aligned:92:16000000
