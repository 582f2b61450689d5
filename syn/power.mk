# =============================================================================
# power.mk  Idle power and energy per request of a synthesized netlist
# =============================================================================

# The stimulus runs on the RTL of the build whose netlist is measured, and
# only its port dump reaches synthesis, so the configuration must come
# through the register block and not from a testbench force.
POWER_CFG     ?= reduced
POWER_CYCLES  ?= 640
POWER_DIR      = $(BUILD)/power/$(POWER_CFG)_$(POWER_CYCLES)
POWER_NETLIST := $(BUILD)/syn/$(POWER_CFG)/$(TOP).v
POWER_TEST    := test_power_trace
POWER_HALF    := $(shell echo $$(( $(POWER_CYCLES) / 2 )))

# Every dump starts at reset. The second half of the full dump less its
# first half leaves out the reset and the links coming up, and so gives the
# idle power and the energy of the trace once it runs.
#
# Synthesis runs a netlist on fewer clocks of a dump the larger the design
# (between 640 and 768 of the reduced netlist). The short run is the loaded
# one with its dump cut 16 cycles earlier, and an estimate equal to that of
# the loaded run shows that the end of the dump was not read.
POWER_RUNS := idle idle_half load load_half load_short

# Synthesis reports registers and other cells only. Each dump but the short
# one is estimated twice more, once with the macros' power taken out of
# their libraries and once with the clock gates' power taken out, and the
# differences give those groups.
POWER_SPLIT_RUNS     := idle idle_half load load_half
POWER_GATE_CELLS     := ICG*
POWER_GATE_LIB       := $(strip $(foreach lib,$(SYN_CELL_LIBS),$(if $(findstring _SEQ_,$(notdir $(lib))),$(lib))))
POWER_LIB_DIR         = $(BUILD)/power/libs
POWER_NO_MACRO_LIBS   = $(foreach m,$(SYN_MACROS),$(POWER_LIB_DIR)/$(m).lib)
POWER_NO_GATE_LIB     = $(POWER_LIB_DIR)/$(notdir $(POWER_GATE_LIB))
POWER_REPORTS         = $(foreach run,$(POWER_RUNS),$(POWER_DIR)/$(run)/power.rpt) \
                        $(foreach run,$(POWER_SPLIT_RUNS),$(POWER_DIR)/$(run)/no_macros.rpt \
                          $(POWER_DIR)/$(run)/no_gates.rpt)

# An estimate is made again when its script changes
POWER_SCRIPT         := $(wildcard $(POWER_ESTIMATE))

# Libraries of each estimate, standard cells first and macros last
POWER_LIBS_power      = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
POWER_LIBS_no_macros  = $(SYN_CELL_LIBS) $(POWER_NO_MACRO_LIBS)
POWER_LIBS_no_gates   = $(patsubst $(POWER_GATE_LIB),$(POWER_NO_GATE_LIB),$(SYN_CELL_LIBS)) \
                        $(SYN_MACRO_LIBS)

POWER_FILTER_idle       := PowerIdle
POWER_FILTER_idle_half  := PowerIdle
POWER_FILTER_load       := PowerQuarterLoad
POWER_FILTER_load_half  := PowerQuarterLoad
POWER_FILTER_load_short := PowerQuarterLoad
POWER_CYCLES_idle       := $(POWER_CYCLES)
POWER_CYCLES_idle_half  := $(POWER_HALF)
POWER_CYCLES_load       := $(POWER_CYCLES)
POWER_CYCLES_load_half  := $(POWER_HALF)
POWER_CYCLES_load_short := $(shell echo $$(( $(POWER_CYCLES) - 16 )))

.PHONY: power

# The platform keeps its clock gates in the sequential library
ifneq ($(filter power,$(MAKECMDGOALS)),)
ifneq ($(words $(POWER_GATE_LIB)),1)
$(error no single sequential library among the cell libraries: $(POWER_GATE_LIB))
endif
endif

# The dumps take minutes, so they stay for the next estimate
.PRECIOUS: $(POWER_DIR)/%/window.json

power: $(POWER_REPORTS)
	$(POWER_SUMMARY) $(POWER_DIR) --netlist $(POWER_NETLIST) --macro-cells $(SYN_MACROS) \
	  --gate-cells '$(POWER_GATE_CELLS)'

# -----------------------------------------------------------------------------
# Netlist of the measured build
# -----------------------------------------------------------------------------

# A missed clock fails synthesis after the netlist is written, and the
# estimate is still made on that netlist
$(BUILD)/syn/full/$(TOP).v: $(SYN_FILES) $(SYN_SDC)
	$(MAKE) synth CFG=full || test -f $@

# -----------------------------------------------------------------------------
# Port dump of one run in the simulator
# -----------------------------------------------------------------------------

$(POWER_DIR)/%/window.json: $(SYN_FILES) dv/tb/kh_tb.sv dv/tests/$(POWER_TEST).py dv/khtb/trace.py
	@rm -f $@ $(@D)/ports.vcd
	-COCOTB_TEST_FILTER=$(POWER_FILTER_$*) KH_POWER_WINDOW=$(abspath $@) \
	  KH_POWER_CYCLES=$(POWER_CYCLES_$*) KH_POWER_FROM=$(POWER_HALF) \
	  $(SIM_COCOTB) $(TB_F) $(TB_TOP) $(POWER_TEST) $(@D) $(SEED) \
	  $(call SIM_DEFINE,KH_TB_PORT_VCD) $(call SIM_DEFINE,KH_TB_CFG_FROM_REGISTER) \
	  $(if $(filter reduced,$(POWER_CFG)),$(call SIM_DEFINE,KH_CFG_REDUCED)) \
	  +kh_port_vcd=$(abspath $(@D))/ports.vcd
	python3 dv/check_results.py $(@D)/results.xml
	@test -s $(@D)/ports.vcd || { echo "no port dump in $(@D)"; exit 1; }
	@test -s $@ || { echo "no window figures in $@"; exit 1; }

# -----------------------------------------------------------------------------
# Power of the netlist on one dump, by synthesis
# -----------------------------------------------------------------------------

define POWER_RUN
@rm -f $@
POWER_TOP="$(TOP)" POWER_NETLIST="$(POWER_NETLIST)" POWER_SDC="$(SYN_SDC)" \
  POWER_LIBS="$(POWER_LIBS_$(1))" POWER_VCD="$(@D)/ports.vcd" \
  POWER_SCOPE="$(TB_TOP)" POWER_OUT="$@" $(POWER_ESTIMATE) > $(@D)/$(1).log 2>&1 \
  || { tail -30 $(@D)/$(1).log; exit 1; }
endef

$(POWER_DIR)/%/power.rpt: $(POWER_DIR)/%/window.json $(POWER_NETLIST) $(POWER_SCRIPT)
	$(call POWER_RUN,power)

$(POWER_DIR)/%/no_macros.rpt: $(POWER_DIR)/%/window.json $(POWER_NETLIST) $(POWER_SCRIPT) \
                              $(POWER_NO_MACRO_LIBS)
	$(call POWER_RUN,no_macros)

$(POWER_DIR)/%/no_gates.rpt: $(POWER_DIR)/%/window.json $(POWER_NETLIST) $(POWER_SCRIPT) \
                             $(POWER_NO_GATE_LIB)
	$(call POWER_RUN,no_gates)

# -----------------------------------------------------------------------------
# Libraries with the power of macros or of clock gates taken out
# -----------------------------------------------------------------------------

$(POWER_NO_MACRO_LIBS): $(POWER_LIB_DIR)/%.lib: $(SYN_LIB_DIR)/%.lib syn/liberty_no_power.py
	python3 syn/liberty_no_power.py $< $@

$(POWER_NO_GATE_LIB): $(POWER_GATE_LIB) syn/liberty_no_power.py
	python3 syn/liberty_no_power.py $< $@ --cells '$(POWER_GATE_CELLS)'
