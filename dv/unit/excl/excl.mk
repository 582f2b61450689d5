# =============================================================================
# excl.mk  Exclusive monitor testbench
# =============================================================================

ifndef SIM_COCOTB
include tools/tools.mk
endif

EXCL_TB_F   := dv/unit/excl/excl.f
EXCL_TB_TOP := tb_excl
EXCL_OUT    := $(or $(BUILD),build)/unit/excl

.PHONY: test-excl

# The simulator exits 0 on a failed cocotb test, so the verdict reads the
# results file
UNIT_TESTS += test-excl

test-excl:
	@rm -rf $(EXCL_OUT)
	PYTHONPATH=$(CURDIR)/dv/unit/excl $(SIM_COCOTB) $(EXCL_TB_F) $(EXCL_TB_TOP) test_excl_unit $(EXCL_OUT) 1
	python3 dv/check_results.py $(EXCL_OUT)/results.xml
