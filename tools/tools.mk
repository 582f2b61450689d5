# =============================================================================
# tools.mk  Team tool commands used by the Makefile
# =============================================================================

# Simulator: cocotb test module runner (one module a call)
SIM_COCOTB := $(CURDIR)/tools/sim_cocotb.sh

# Simulator: every register and memory starts from a random value
SIM_RANDOM_INIT = -initreg random:$(1)

# Simulator: a preprocessor define
SIM_DEFINE = -D$(1)

# Simulator: SIM_ERROR_LIMIT, when set, ends a run at that many errors
SIM_STOP    = $(if $(SIM_ERROR_LIMIT),--stop-after-errors $(SIM_ERROR_LIMIT))

# Simulator: plain SystemVerilog testbench with assertions
SIM_SV      = poppy sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) $(SIM_STOP)

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CHECK  = gatesyn lint --top $(2) --rules chip --no-latches --blackbox kh_clkgate -f $(1)

TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Synthesis: one run of the core, settings from the environment (syn/syn.mk)
SYNTH := gatesyn $(CURDIR)/tools/synth.tcl

# Synthesis timing report: worst slack and the ten worst paths
TIMING_REPORT := python3 $(CURDIR)/tools/timing_report.py

# Cells, registers and area per unit of the synthesized netlist
AREA_REPORT := python3 $(CURDIR)/tools/area_by_unit.py

# Layout: the flow's own Makefile, with the router in place of OpenROAD
PNR_FLOW_VARS := OPENROAD_EXE=$(shell command -v laypnr)

# Equivalence of a routed block with its RTL
EQUIV_CHECK := $(CURDIR)/tools/eqcheck.sh

# Simulator: a gate netlist with the kit's cell models, functions only
SIM_NETLIST := -nospecify

# Power: one netlist on one port dump, by synthesis
POWER_ESTIMATE := gatesyn $(CURDIR)/tools/power.tcl

# Power: idle power and energy per request from the two estimates
POWER_SUMMARY := python3 $(CURDIR)/tools/power_report.py
