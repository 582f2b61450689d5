# =============================================================================
# regs.mk  Register block and error merging unit testbenches
# =============================================================================

ifndef SIM_SV
include tools/tools.mk
endif

REGS_TB_F       := dv/unit/regs/regs.f
REGS_TB_TOP     := tb_regs
ERR_TB_F        := dv/unit/regs/link_err.f
ERR_TB_TOP      := tb_link_err
POCQ_ERR_TB_F   := dv/unit/regs/pocq_err.f
POCQ_ERR_TB_TOP := tb_pocq_err
SF_REP_TB_F     := dv/unit/regs/sf_report.f
SF_REP_TB_TOP   := tb_sf_report
REGS_SEEDS      ?= 1
REGS_OUT        := $(or $(BUILD),build)/unit/regs

REGS_RUNS := $(foreach s,$(REGS_SEEDS),full_$(s) reduced_$(s) link_err_$(s) pocq_err_$(s) \
             pocq_err_reduced_$(s) sf_report_$(s))

.PHONY: test-regs

UNIT_TESTS += test-regs

# A run passes only if the simulator exits cleanly and the closing line counts
# no failure
test-regs: $(addprefix $(REGS_OUT)/,$(addsuffix .ok,$(REGS_RUNS)))
	@echo "register unit: $(words $(REGS_RUNS)) runs passed"

$(REGS_OUT)/full_%.ok: FORCE
	@mkdir -p $(REGS_OUT)
	@rm -f $@
	$(call SIM_SV,$(REGS_TB_F),$(REGS_TB_TOP),$*) +seed=$* > $(REGS_OUT)/full_$*.log 2>&1 \
	  || { tail -20 $(REGS_OUT)/full_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(REGS_OUT)/full_$*.log || { tail -20 $(REGS_OUT)/full_$*.log; exit 1; }
	@touch $@

$(REGS_OUT)/reduced_%.ok: FORCE
	@mkdir -p $(REGS_OUT)
	@rm -f $@
	$(call SIM_SV,$(REGS_TB_F),$(REGS_TB_TOP),$*) +seed=$* -DKH_CFG_REDUCED > $(REGS_OUT)/reduced_$*.log 2>&1 \
	  || { tail -20 $(REGS_OUT)/reduced_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(REGS_OUT)/reduced_$*.log || { tail -20 $(REGS_OUT)/reduced_$*.log; exit 1; }
	@touch $@

$(REGS_OUT)/link_err_%.ok: FORCE
	@mkdir -p $(REGS_OUT)
	@rm -f $@
	$(call SIM_SV,$(ERR_TB_F),$(ERR_TB_TOP),$*) +seed=$* > $(REGS_OUT)/link_err_$*.log 2>&1 \
	  || { tail -20 $(REGS_OUT)/link_err_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(REGS_OUT)/link_err_$*.log || { tail -20 $(REGS_OUT)/link_err_$*.log; exit 1; }
	@touch $@

$(REGS_OUT)/pocq_err_%.ok: FORCE
	@mkdir -p $(REGS_OUT)
	@rm -f $@
	$(call SIM_SV,$(POCQ_ERR_TB_F),$(POCQ_ERR_TB_TOP),$*) +seed=$* > $(REGS_OUT)/pocq_err_$*.log 2>&1 \
	  || { tail -20 $(REGS_OUT)/pocq_err_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(REGS_OUT)/pocq_err_$*.log || { tail -20 $(REGS_OUT)/pocq_err_$*.log; exit 1; }
	@touch $@

$(REGS_OUT)/pocq_err_reduced_%.ok: FORCE
	@mkdir -p $(REGS_OUT)
	@rm -f $@
	$(call SIM_SV,$(POCQ_ERR_TB_F),$(POCQ_ERR_TB_TOP),$*) +seed=$* -DKH_CFG_REDUCED > $(REGS_OUT)/pocq_err_reduced_$*.log 2>&1 \
	  || { tail -20 $(REGS_OUT)/pocq_err_reduced_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(REGS_OUT)/pocq_err_reduced_$*.log || { tail -20 $(REGS_OUT)/pocq_err_reduced_$*.log; exit 1; }
	@touch $@

$(REGS_OUT)/sf_report_%.ok: FORCE
	@mkdir -p $(REGS_OUT)
	@rm -f $@
	$(call SIM_SV,$(SF_REP_TB_F),$(SF_REP_TB_TOP),$*) +seed=$* > $(REGS_OUT)/sf_report_$*.log 2>&1 \
	  || { tail -20 $(REGS_OUT)/sf_report_$*.log; exit 1; }
	@grep -Eq "^[0-9]+ passed, 0 failed" $(REGS_OUT)/sf_report_$*.log || { tail -20 $(REGS_OUT)/sf_report_$*.log; exit 1; }
	@touch $@
