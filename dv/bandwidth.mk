# =============================================================================
# bandwidth.mk  Read bandwidth on ten seeds
# =============================================================================

BANDWIDTH_SEEDS  := 1 2 3 4 5 6 7 8 9 10
BANDWIDTH_TARGET := 0.85
BANDWIDTH_DIRS   := $(foreach seed,$(BANDWIDTH_SEEDS),$(BUILD)/bandwidth/seed$(seed))

.PHONY: bandwidth-seeds

# Each seed runs in its own folder, so the runs can go in parallel
bandwidth-seeds: $(addsuffix /results.xml,$(BANDWIDTH_DIRS))
	python3 dv/scripts/bandwidth_seeds.py --target $(BANDWIDTH_TARGET) $(BANDWIDTH_DIRS)

# A failed run still leaves its log, which the summary reads and judges
$(BUILD)/bandwidth/seed%/results.xml: FORCE
	-$(SIM_COCOTB) $(TB_F) $(TB_TOP) test_bandwidth $(BUILD)/bandwidth/seed$* $*
