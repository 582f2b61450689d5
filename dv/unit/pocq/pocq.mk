# =============================================================================
# pocq.mk  Tracker unit testbench, both builds
# =============================================================================

ifndef SIM_SV
include tools/tools.mk
endif

POCQ_TB_F   := dv/unit/pocq/pocq.f
POCQ_TB_TOP := tb_pocq
POCQ_SEEDS  ?= 1 2
POCQ_OUT    := $(or $(BUILD),build)/unit/pocq

POCQ_RUNS := $(foreach s,$(POCQ_SEEDS),full_$(s) reduced_$(s))

.PHONY: test-pocq

# A run passes only if the simulator exits cleanly and the closing line counts
# no failure
UNIT_TESTS += test-pocq

test-pocq: $(addprefix $(POCQ_OUT)/,$(addsuffix .ok,$(POCQ_RUNS)))
	@echo "tracker unit: $(words $(POCQ_RUNS)) runs passed"

$(POCQ_OUT)/full_%.ok: FORCE
	@mkdir -p $(POCQ_OUT)
	@rm -f $@
	$(call SIM_SV,$(POCQ_TB_F),$(POCQ_TB_TOP),$*) +seed=$* > $(POCQ_OUT)/full_$*.log 2>&1 \
	  || { tail -20 $(POCQ_OUT)/full_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(POCQ_OUT)/full_$*.log || { tail -20 $(POCQ_OUT)/full_$*.log; exit 1; }
	@touch $@

$(POCQ_OUT)/reduced_%.ok: FORCE
	@mkdir -p $(POCQ_OUT)
	@rm -f $@
	$(call SIM_SV,$(POCQ_TB_F),$(POCQ_TB_TOP),$*) +seed=$* -DKH_CFG_REDUCED > $(POCQ_OUT)/reduced_$*.log 2>&1 \
	  || { tail -20 $(POCQ_OUT)/reduced_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(POCQ_OUT)/reduced_$*.log || { tail -20 $(POCQ_OUT)/reduced_$*.log; exit 1; }
	@touch $@
