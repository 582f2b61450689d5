# =============================================================================
# coverage.mk  Line, branch and cover-point coverage under Verilator
# =============================================================================

COV_OUT   := $(or $(BUILD),build)/coverage
COV_LIMIT ?= 90

# Every top-level module runs on one build without the testbench's way-count
# force, which gives the same way count as the register's reset value. Left
# out: test_sf_activity, whose 4-way case needs that force, test_bandwidth,
# the longest module, whose random reads test_random and test_random_seeds
# also send, the modules of the reduced build, and test_macro_build, which
# runs on the simulation models of the RAM macros.
COV_SKIP  := test_sf_activity test_bandwidth $(REDUCED_TESTS) test_macro_build
COV_TESTS ?= $(filter-out $(COV_SKIP),$(TESTS))

# Unit testbenches in the full build: name, file list, top, pass line, seeds
COV_UNITS      := sf mem pocq pwr regs linkerr
COV_sf_F       := dv/unit/sf/tb_kh_sf.f
COV_sf_TOP     := tb_kh_sf
COV_sf_PASS    := ^TB PASS
COV_sf_SEEDS   := 1 2 3
COV_mem_F      := dv/unit/mem/mem.f
COV_mem_TOP    := tb_mem
COV_mem_PASS   := ^[0-9]+ passed, 0 failed
COV_mem_SEEDS  := 1
COV_pocq_F     := dv/unit/pocq/pocq.f
COV_pocq_TOP   := tb_pocq
COV_pocq_PASS  := ^[0-9]+ passed, 0 failed
COV_pocq_SEEDS := 1 2
COV_pwr_F      := dv/unit/pwr/tb_kh_pwr.f
COV_pwr_TOP    := tb_kh_pwr
COV_pwr_PASS   := ^TB PASS
COV_pwr_SEEDS  := 1 2
COV_regs_F     := dv/unit/regs/regs.f
COV_regs_TOP   := tb_regs
COV_regs_PASS  := ^[0-9]+ passed, 0 failed
COV_regs_SEEDS := 1
COV_linkerr_F     := dv/unit/regs/link_err.f
COV_linkerr_TOP   := tb_link_err
COV_linkerr_PASS  := ^[0-9]+ passed, 0 failed
COV_linkerr_SEEDS := 1

# Unit testbenches driven by cocotb: name, file list, top, module
COV_PY_UNITS    := amo excl
COV_amo_F       := dv/unit/amo/amo.f
COV_amo_TOP     := tb_amo
COV_amo_MODULE  := test_amo_unit
COV_excl_F      := dv/unit/excl/excl.f
COV_excl_TOP    := tb_excl
COV_excl_MODULE := test_excl_unit

COV_VFLAGS := --timescale 1ns/1ps --coverage-line --coverage-user --assert \
              --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE \
              --prefix Vtop -o Vtop
# Compiler effort kept low: the cocotb loop, not the model, sets the run time
COV_OPT    := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_VPI     = --vpi -LDFLAGS "-Wl,-rpath,$(COV_LIB) -L$(COV_LIB) -lcocotbvpi_verilator"
COV_LIB     = $(shell cocotb-config --lib-dir)
COV_MAIN    = $(shell cocotb-config --share)/lib/verilator/verilator.cpp
COV_SVA    := $(wildcard dv/formal/kh_sva_*.sv)
COV_SRC    := $(wildcard rtl/*.sv) $(RTL_F) $(COV_SVA) dv/tb/kh_tb.sv dv/tb/kh_tb.f \
              dv/tb/kh_tb_cover.sv dv/coverage/kh_tb_cov.f dv/coverage/public.vlt

COV_TOP_BIN  := $(COV_OUT)/top/obj/Vtop
COV_TOP_DATA := $(foreach t,$(COV_TESTS),$(COV_OUT)/top/$(t)/coverage.dat)
COV_UNIT_DATA := $(foreach u,$(COV_UNITS),$(foreach s,$(COV_$(u)_SEEDS),$(COV_OUT)/unit/$(u)/run_$(s)/coverage.dat))
COV_PY_DATA  := $(foreach u,$(COV_PY_UNITS),$(COV_OUT)/unit/$(u)/run/coverage.dat)
COV_RESULTS  := $(COV_TOP_DATA:coverage.dat=results.xml) $(COV_PY_DATA:coverage.dat=results.xml)

.PHONY: coverage coverage-build

# -----------------------------------------------------------------------------
# Verdict: every run passed, then the merged figures and cover points
# -----------------------------------------------------------------------------

coverage: $(COV_TOP_DATA) $(COV_UNIT_DATA) $(COV_PY_DATA) | $(COV_OUT)/sampled.txt
	cat dv/known_failures.txt dv/coverage/known_failures.txt > $(COV_OUT)/known.txt
	python3 dv/check_results.py --known $(COV_OUT)/known.txt $(COV_RESULTS)
	verilator_coverage --write $(COV_OUT)/merged.dat $^
	python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
	  --holes dv/coverage/holes.txt --limit $(COV_LIMIT) \
	  --uncovered $(COV_OUT)/uncovered.txt $(COV_OUT)/merged.dat \
	  > $(COV_OUT)/report.txt; status=$$?; cat $(COV_OUT)/report.txt; exit $$status

coverage-build: $(COV_OUT)/sampled.txt $(COV_TOP_BIN) \
  $(foreach u,$(COV_UNITS) $(COV_PY_UNITS),$(COV_OUT)/unit/$(u)/obj/Vtop)

# Verilator takes the past value of a net declared in a generate loop from the
# loop's first copy, so a property that reads one checks another lane
$(COV_OUT)/sampled.txt: $(wildcard rtl/*.sv) $(RTL_F) $(COV_SVA) dv/coverage/check_sampled.py
	@mkdir -p $(@D)
	python3 dv/coverage/check_sampled.py --top $(TOP) -f $(RTL_F) $(COV_SVA) > $@.tmp \
	  || { cat $@.tmp; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@
	@cat $@

# -----------------------------------------------------------------------------
# Top-level testbench with the cover points bound in
# -----------------------------------------------------------------------------

$(COV_TOP_BIN): $(COV_SRC)
	@mkdir -p $(COV_OUT)/top
	verilator -cc --exe -Mdir $(COV_OUT)/top/obj --top-module kh_tb $(COV_VFLAGS) \
	  $(COV_VPI) -DKH_TB_CFG_FROM_REGISTER dv/coverage/public.vlt \
	  -f dv/coverage/kh_tb_cov.f $(COV_MAIN) > $(COV_OUT)/top/verilate.log 2>&1 \
	  || { tail -20 $(COV_OUT)/top/verilate.log; exit 1; }
	+$(MAKE) -s -C $(COV_OUT)/top/obj -f Vtop.mk $(COV_OPT) > $(COV_OUT)/top/compile.log 2>&1 \
	  || { tail -20 $(COV_OUT)/top/compile.log; exit 1; }

$(COV_OUT)/top/%/coverage.dat: $(COV_TOP_BIN) FORCE
	dv/coverage/run_cocotb.sh $(COV_TOP_BIN) kh_tb $* $(COV_OUT)/top/$* $(SEED) \
	  $(if $(filter $*,$(RANDOM_INIT_TESTS)),+verilator+rand+reset+2)

# -----------------------------------------------------------------------------
# Unit testbenches
# -----------------------------------------------------------------------------

define COV_UNIT_RULES
$(COV_OUT)/unit/$(1)/obj/Vtop: $(COV_SRC) $(wildcard dv/unit/*/*)
	@mkdir -p $(COV_OUT)/unit/$(1)
	verilator -cc --exe --main --timing -Mdir $(COV_OUT)/unit/$(1)/obj \
	  --top-module $(COV_$(1)_TOP) $(COV_VFLAGS) -f $(COV_$(1)_F) \
	  > $(COV_OUT)/unit/$(1)/verilate.log 2>&1 \
	  || { tail -20 $(COV_OUT)/unit/$(1)/verilate.log; exit 1; }
	+$(MAKE) -s -C $(COV_OUT)/unit/$(1)/obj -f Vtop.mk $(COV_OPT) \
	  > $(COV_OUT)/unit/$(1)/compile.log 2>&1 \
	  || { tail -20 $(COV_OUT)/unit/$(1)/compile.log; exit 1; }

$(COV_OUT)/unit/$(1)/run_%/coverage.dat: $(COV_OUT)/unit/$(1)/obj/Vtop FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	$$< +seed=$$* +verilator+seed+$$* +verilator+coverage+file+$$@ > $$(@D)/sim.log 2>&1 \
	  || { tail -20 $$(@D)/sim.log; exit 1; }
	@grep -Eq "$(COV_$(1)_PASS)" $$(@D)/sim.log || { tail -20 $$(@D)/sim.log; exit 1; }
	@test -s $$@ || { echo "$(1): no coverage data written"; exit 1; }
endef

define COV_PY_UNIT_RULES
$(COV_OUT)/unit/$(1)/obj/Vtop: $(COV_SRC) $(wildcard dv/unit/$(1)/*)
	@mkdir -p $(COV_OUT)/unit/$(1)
	verilator -cc --exe -Mdir $(COV_OUT)/unit/$(1)/obj --top-module $(COV_$(1)_TOP) \
	  $(COV_VFLAGS) $(COV_VPI) --public-flat-rw -f $(COV_$(1)_F) $(COV_MAIN) \
	  > $(COV_OUT)/unit/$(1)/verilate.log 2>&1 \
	  || { tail -20 $(COV_OUT)/unit/$(1)/verilate.log; exit 1; }
	+$(MAKE) -s -C $(COV_OUT)/unit/$(1)/obj -f Vtop.mk $(COV_OPT) \
	  > $(COV_OUT)/unit/$(1)/compile.log 2>&1 \
	  || { tail -20 $(COV_OUT)/unit/$(1)/compile.log; exit 1; }

$(COV_OUT)/unit/$(1)/run/coverage.dat: $(COV_OUT)/unit/$(1)/obj/Vtop FORCE
	PYTHONPATH=$(CURDIR)/dv/unit/$(1) dv/coverage/run_cocotb.sh $$< $(COV_$(1)_TOP) \
	  $(COV_$(1)_MODULE) $$(@D) 1
endef

$(foreach u,$(COV_UNITS),$(eval $(call COV_UNIT_RULES,$(u))))
$(foreach u,$(COV_PY_UNITS),$(eval $(call COV_PY_UNIT_RULES,$(u))))
