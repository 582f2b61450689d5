# =============================================================================
# link.mk  Forward slot, data buffer and reserved credit testbenches
# =============================================================================

ifndef SIM_SV
include tools/tools.mk
endif

LINK_TB_F    := dv/unit/link/link.f
LINK_TB_TOP  := tb_link_fwd
LINK_DAT_F   := dv/unit/link/link_rx_dat.f
LINK_DAT_TOP := tb_link_rx_dat
LINK_RES_F   := dv/unit/link/link_reserve.f
LINK_RES_TOP := tb_link_reserve
LINK_SEEDS   ?= 1 2
LINK_OUT     := $(or $(BUILD),build)/unit/link
LINK_RUNS    := $(foreach s,$(LINK_SEEDS),fwd_$(s) rx_dat_$(s) reserve_$(s))

.PHONY: test-link

UNIT_TESTS += test-link

# A run passes only if the simulator exits cleanly and the closing line counts
# no failure
test-link: $(addprefix $(LINK_OUT)/,$(addsuffix .ok,$(LINK_RUNS)))
	@echo "link unit: $(words $(LINK_RUNS)) runs passed"

$(LINK_OUT)/fwd_%.ok: FORCE
	@mkdir -p $(LINK_OUT)
	@rm -f $@
	$(call SIM_SV,$(LINK_TB_F),$(LINK_TB_TOP),$*) +seed=$* > $(LINK_OUT)/fwd_$*.log 2>&1 \
	  || { tail -20 $(LINK_OUT)/fwd_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(LINK_OUT)/fwd_$*.log || { tail -20 $(LINK_OUT)/fwd_$*.log; exit 1; }
	@touch $@

$(LINK_OUT)/rx_dat_%.ok: FORCE
	@mkdir -p $(LINK_OUT)
	@rm -f $@
	$(call SIM_SV,$(LINK_DAT_F),$(LINK_DAT_TOP),$*) +seed=$* > $(LINK_OUT)/rx_dat_$*.log 2>&1 \
	  || { tail -20 $(LINK_OUT)/rx_dat_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(LINK_OUT)/rx_dat_$*.log || { tail -20 $(LINK_OUT)/rx_dat_$*.log; exit 1; }
	@touch $@

$(LINK_OUT)/reserve_%.ok: FORCE
	@mkdir -p $(LINK_OUT)
	@rm -f $@
	$(call SIM_SV,$(LINK_RES_F),$(LINK_RES_TOP),$*) +seed=$* > $(LINK_OUT)/reserve_$*.log 2>&1 \
	  || { tail -20 $(LINK_OUT)/reserve_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(LINK_OUT)/reserve_$*.log || { tail -20 $(LINK_OUT)/reserve_$*.log; exit 1; }
	@touch $@
