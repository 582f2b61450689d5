# =============================================================================
# Makefile  Lint, test, elaboration and model targets
# =============================================================================

include tools/tools.mk

BUILD      := build
RTL_F      := rtl/kh_hnf.f
TOP        := kh_hnf
TB_F       := dv/tb/kh_tb.f
TB_TOP     := kh_tb
SEED       ?= 1
# The longest modules start first, so that a parallel run ends sooner
LONG_TESTS := test_sf_activity test_power_ways test_bandwidth test_all_flows
# Modules run only by their own targets, with defines of their own
OWN_TARGET_TESTS := test_power_trace
TESTS      ?= $(LONG_TESTS) $(filter-out $(LONG_TESTS) $(OWN_TARGET_TESTS),$(sort $(basename $(notdir \
              $(wildcard dv/tests/test_*.py)))))
# Modules run from a random initial state instead of the simulator's default
RANDOM_INIT_TESTS := test_random_init
# Modules run on the reduced build
REDUCED_TESTS     := test_reduced test_regs_reduced test_reduced_isolation
# Modules run with the RAM wrappers mapped onto the macro models
MACRO_TESTS       := test_macro_build
TB_MACRO_F        := dv/tb/kh_tb_macros.f
# Modules whose way count comes from SF_WAY_CTRL instead of the testbench
REGISTER_TESTS    := test_regs test_regs_reduced test_errlog test_counters test_power_ways \
                     test_power_disconnect test_power_qchannel test_reset test_all_flows test_dct \
                     test_cover_holes test_idle_power
LINT_FLAGS := --lint-only -Wall --top-module $(TOP)

.PHONY: all lint lint-quick test test-top test-units elab synth area mutants model tool-versions clean

CFG        ?= full

include syn/syn.mk
include syn/power.mk
include $(sort $(wildcard dv/unit/*/*.mk))
include dv/bandwidth.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

all: lint test elab

# -----------------------------------------------------------------------------
# Lint: both shipped builds, Verilator and slang
# -----------------------------------------------------------------------------

lint:
	verilator $(LINT_FLAGS) -f $(RTL_F)
	verilator $(LINT_FLAGS) -DKH_CFG_REDUCED -f $(RTL_F)
	slang --top $(TOP) -f $(RTL_F)
	slang --top $(TOP) -DKH_CFG_REDUCED -f $(RTL_F)

# Compile check only, used before a mutant is simulated
lint-quick:
	slang -q --top $(TOP) -f $(RTL_F)

# -----------------------------------------------------------------------------
# Tests: every cocotb module under dv/tests, then one verdict
# -----------------------------------------------------------------------------

TEST_RESULTS := $(addprefix $(BUILD)/test/,$(addsuffix /results.xml,$(TESTS)))

test: test-top test-units

test-top: $(TEST_RESULTS)
	python3 dv/check_results.py --known dv/known_failures.txt $(TEST_RESULTS)

# Unit testbenches, each named by its own make include
test-units: $(UNIT_TESTS)

$(BUILD)/test/%/results.xml: FORCE
	-$(SIM_COCOTB) $(if $(filter $*,$(MACRO_TESTS)),$(TB_MACRO_F),$(TB_F)) $(TB_TOP) $* \
	  $(BUILD)/test/$* $(SEED) \
	  $(if $(filter $*,$(MACRO_TESTS)),$(call SIM_DEFINE,KH_RAM_MACROS)) \
	  $(if $(filter $*,$(RANDOM_INIT_TESTS)),$(call SIM_RANDOM_INIT,$(SEED))) \
	  $(if $(filter $*,$(REDUCED_TESTS)),$(call SIM_DEFINE,KH_CFG_REDUCED)) \
	  $(if $(filter $*,$(REGISTER_TESTS)),$(call SIM_DEFINE,KH_TB_CFG_FROM_REGISTER))

FORCE:

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

elab:
	$(call ELAB_CHECK,$(RTL_F),$(TOP))

# -----------------------------------------------------------------------------
# Synthesis and timing at the slow corner (CFG=full or CFG=reduced)
# -----------------------------------------------------------------------------

SYN_FILES := $(shell grep -v '^ *\(#\|$$\)' $(RTL_F))

synth:
	@case "$(CFG)" in full|reduced) ;; *) echo "CFG must be full or reduced"; exit 1;; esac
	@mkdir -p $(SYN_OUT)
	@rm -f $(SYN_OUT)/*.rpt $(SYN_OUT)/*.v $(SYN_OUT)/synth.log
	SYN_TOP="$(SYN_TOP)" SYN_FILES="$(SYN_FILES)" SYN_DEFINES="$(SYN_DEFINES)" \
	  SYN_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" SYN_DONT_USE="$(SYN_DONT_USE)" \
	  SYN_SDC="$(SYN_SDC)" SYN_OUT="$(SYN_OUT)" SYN_THREADS="$(SYN_THREADS)" \
	  SYN_EFFORT="$(SYN_EFFORT)" $(SYNTH) > $(SYN_OUT)/synth.log 2>&1 \
	  || { tail -30 $(SYN_OUT)/synth.log; exit 1; }
	$(TIMING_REPORT) $(SYN_OUT)/timing.rpt $(SYN_OUT)/synth.log

# Cells, registers and area per unit of the last synthesis run of CFG
area:
	$(AREA_REPORT) --netlist $(SYN_OUT)/$(SYN_TOP).v --area-report $(SYN_OUT)/area.rpt \
	  --lib $(SYN_CELL_LIBS) --macro-lib $(SYN_MACRO_LIBS)

# -----------------------------------------------------------------------------
# Layout and netlist checks of the reduced build, block by block
# -----------------------------------------------------------------------------

include syn/pnr/pnr.mk

# -----------------------------------------------------------------------------
# The clock-enable faults, then the mutant table, whose counts end the output
# -----------------------------------------------------------------------------

mutants:
	python3 dv/mutants/gating.py; status=$$?; python3 dv/mutants/run.py || status=1; exit $$status

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------

model:
	bash model/run_models.sh

tool-versions:
	$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
