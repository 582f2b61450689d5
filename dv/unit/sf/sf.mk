# =============================================================================
# sf.mk  Snoop-filter unit testbench, both builds
# =============================================================================

ifndef SIM_SV
include tools/tools.mk
endif

SF_TB_F   := dv/unit/sf/tb_kh_sf.f
SF_TB_TOP := tb_kh_sf
SF_SEEDS  ?= 1 2 3
SF_OUT    := $(or $(BUILD),build)/unit/sf

SF_RUNS := $(foreach s,$(SF_SEEDS),full_$(s) reduced_$(s))

.PHONY: test-sf

# A run passes only if the simulator exits cleanly and the testbench printed
# its pass line
UNIT_TESTS += test-sf

test-sf: $(addprefix $(SF_OUT)/,$(addsuffix .ok,$(SF_RUNS)))
	@echo "snoop-filter unit: $(words $(SF_RUNS)) runs passed"

$(SF_OUT)/full_%.ok: FORCE
	@mkdir -p $(SF_OUT)
	@rm -f $@
	$(call SIM_SV,$(SF_TB_F),$(SF_TB_TOP),$*) +seed=$* > $(SF_OUT)/full_$*.log 2>&1 \
	  || { tail -20 $(SF_OUT)/full_$*.log; exit 1; }
	@grep -q "^TB PASS" $(SF_OUT)/full_$*.log || { tail -20 $(SF_OUT)/full_$*.log; exit 1; }
	@touch $@

$(SF_OUT)/reduced_%.ok: FORCE
	@mkdir -p $(SF_OUT)
	@rm -f $@
	$(call SIM_SV,$(SF_TB_F),$(SF_TB_TOP),$*) +seed=$* -DKH_CFG_REDUCED > $(SF_OUT)/reduced_$*.log 2>&1 \
	  || { tail -20 $(SF_OUT)/reduced_$*.log; exit 1; }
	@grep -q "^TB PASS" $(SF_OUT)/reduced_$*.log || { tail -20 $(SF_OUT)/reduced_$*.log; exit 1; }
	@touch $@

FORCE:
