# =============================================================================
# mem.mk  Memory requester and line buffer testbench, both builds
# =============================================================================

ifndef SIM_SV
include tools/tools.mk
endif

MEM_TB_F   := dv/unit/mem/mem.f
MEM_TB_TOP := tb_mem
MEM_SEEDS  ?= 1
MEM_OUT    := $(or $(BUILD),build)/unit/mem

MEM_RUNS := $(foreach s,$(MEM_SEEDS),full_$(s) reduced_$(s))

.PHONY: test-mem

# A run passes only if the simulator exits cleanly and the closing line counts
# no failure
UNIT_TESTS += test-mem

test-mem: $(addprefix $(MEM_OUT)/,$(addsuffix .ok,$(MEM_RUNS)))
	@echo "memory unit: $(words $(MEM_RUNS)) runs passed"

$(MEM_OUT)/full_%.ok: FORCE
	@mkdir -p $(MEM_OUT)
	@rm -f $@
	$(call SIM_SV,$(MEM_TB_F),$(MEM_TB_TOP),$*) > $(MEM_OUT)/full_$*.log 2>&1 \
	  || { tail -20 $(MEM_OUT)/full_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(MEM_OUT)/full_$*.log || { tail -20 $(MEM_OUT)/full_$*.log; exit 1; }
	@touch $@

$(MEM_OUT)/reduced_%.ok: FORCE
	@mkdir -p $(MEM_OUT)
	@rm -f $@
	$(call SIM_SV,$(MEM_TB_F),$(MEM_TB_TOP),$*) -DKH_CFG_REDUCED > $(MEM_OUT)/reduced_$*.log 2>&1 \
	  || { tail -20 $(MEM_OUT)/reduced_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(MEM_OUT)/reduced_$*.log || { tail -20 $(MEM_OUT)/reduced_$*.log; exit 1; }
	@touch $@
