# =============================================================================
# amo.mk  Atomic unit testbench
# =============================================================================

ifndef SIM_COCOTB
include tools/tools.mk
endif

AMO_TB_F   := dv/unit/amo/amo.f
AMO_TB_TOP := tb_amo
AMO_OUT    := $(or $(BUILD),build)/unit/amo

.PHONY: test-amo

# The simulator exits 0 on a failed cocotb test, so the verdict reads the
# results file
UNIT_TESTS += test-amo

test-amo:
	@rm -rf $(AMO_OUT)
	PYTHONPATH=$(CURDIR)/dv/unit/amo $(SIM_COCOTB) $(AMO_TB_F) $(AMO_TB_TOP) test_amo_unit $(AMO_OUT) 1
	python3 dv/check_results.py $(AMO_OUT)/results.xml
