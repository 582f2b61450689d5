# =============================================================================
# link.mk  Forward slot testbench of the link
# =============================================================================

ifndef SIM_SV
include tools/tools.mk
endif

LINK_TB_F   := dv/unit/link/link.f
LINK_TB_TOP := tb_link_fwd
LINK_SEEDS  ?= 1 2
LINK_OUT    := $(or $(BUILD),build)/unit/link

.PHONY: test-link

UNIT_TESTS += test-link

# A run passes only if the simulator exits cleanly and the closing line counts
# no failure
test-link: $(addprefix $(LINK_OUT)/fwd_,$(addsuffix .ok,$(LINK_SEEDS)))
	@echo "link unit: $(words $(LINK_SEEDS)) runs passed"

$(LINK_OUT)/fwd_%.ok: FORCE
	@mkdir -p $(LINK_OUT)
	@rm -f $@
	$(call SIM_SV,$(LINK_TB_F),$(LINK_TB_TOP),$*) +seed=$* > $(LINK_OUT)/fwd_$*.log 2>&1 \
	  || { tail -20 $(LINK_OUT)/fwd_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(LINK_OUT)/fwd_$*.log || { tail -20 $(LINK_OUT)/fwd_$*.log; exit 1; }
	@touch $@
