# =============================================================================
# pwr.mk  Power-manager unit testbench
# =============================================================================

ifndef SIM_SV
include tools/tools.mk
endif

PWR_TB_F   := dv/unit/pwr/tb_kh_pwr.f
PWR_TB_TOP := tb_kh_pwr
PWR_SEEDS  ?= 1 2
PWR_OUT    := $(or $(BUILD),build)/unit/pwr

.PHONY: test-pwr

# A run passes only if the simulator exits cleanly and the testbench printed
# its pass line
UNIT_TESTS += test-pwr

test-pwr: $(addprefix $(PWR_OUT)/run_,$(addsuffix .ok,$(PWR_SEEDS)))
	@echo "power-manager unit: $(words $(PWR_SEEDS)) runs passed"

$(PWR_OUT)/run_%.ok: FORCE
	@mkdir -p $(PWR_OUT)
	@rm -f $@
	$(call SIM_SV,$(PWR_TB_F),$(PWR_TB_TOP),$*) +seed=$* > $(PWR_OUT)/run_$*.log 2>&1 \
	  || { tail -20 $(PWR_OUT)/run_$*.log; exit 1; }
	@grep -q "^TB PASS" $(PWR_OUT)/run_$*.log || { tail -20 $(PWR_OUT)/run_$*.log; exit 1; }
	@touch $@

FORCE:
