# =============================================================================
# pnr.mk  Layout and equivalence of the reduced build, block by block
# =============================================================================

# -----------------------------------------------------------------------------
# Blocks
# -----------------------------------------------------------------------------

# Units are laid out whole, but for the snoop filter and the links. The
# snoop filter is laid out as one bank and the victim buffer. Of the links,
# the RN data merge is laid out at two of its twelve ports, as one port's
# FIFOs alone come to some 13,000 cells, with one data receiver beside it.
# Larger blocks come first in each pair, so that two runs end at about the
# same time.
PNR_BLOCKS ?= pocq excl dbuf admit mem amo sf_bank regs snp pwr sf_vb \
              link_dat_merge link_rx_dat

PNR_TOP_admit          := kh_admit
PNR_TOP_pocq           := kh_pocq
PNR_TOP_excl           := kh_excl
PNR_TOP_sf_bank        := kh_sf_bank
PNR_TOP_sf_vb          := kh_sf_vb
PNR_TOP_snp            := kh_snp
PNR_TOP_mem            := kh_mem
PNR_TOP_dbuf           := kh_dbuf
PNR_TOP_amo            := kh_amo
PNR_TOP_pwr            := kh_pwr
PNR_TOP_regs           := kh_regs
PNR_TOP_link_dat_merge := kh_link_dat_merge
PNR_TOP_link_rx_dat    := kh_link_rx_chan

# Parameters of the instance that the block stands for, and the reduced port
# count of the data merge. The data receiver is an SN-F port's, whose flit
# is 329 bits and whose head register holds the opcode, TxnID and DataID.
PNR_PARAMS_sf_bank        := BANK=0
PNR_PARAMS_link_dat_merge := PORTS=2
PNR_PARAMS_link_rx_dat    := WIDTH=329 \
                             HEAD_MASK=329'h001ffc00010000000000000000000000000000000000000000000000000000000000000000000000000

# Sub-blocks of the links and the SF victim buffer take the gated clock at a
# port of their own. The data merge has one gated clock per port, and the
# equivalence check names each bit, two for the two ports above.
PNR_GCLK_link_dat_merge := i_gclk[0] i_gclk[1]

PNR_CLOCKS       = i_clk $(if $(filter link_% sf_vb,$(1)),$(or $(PNR_GCLK_$(1)),i_gclk))

PNR_DIR          := $(BUILD)/pnr
PNR_CORES        ?= 2
PNR_DEFINES      := KH_RAM_MACROS KH_CLKGATE_CELL KH_CFG_REDUCED
PNR_SETTINGS_DIR := $(CURDIR)/syn/pnr
PNR_FLOW_STAGE   ?= finish
PNR_UTILIZATION  ?= 35

PNR_STATUS  := $(foreach b,$(PNR_BLOCKS),$(PNR_DIR)/$(b)/layout.status)
EQ_STATUS   := $(foreach b,$(PNR_BLOCKS),$(PNR_DIR)/$(b)/eq.status)

.PHONY: pnr pnr-layout pnr-equiv pnr-report netlist-sim netlist-xcheck

# The report reads every status file, so none is deleted as intermediate
.PRECIOUS: $(PNR_DIR)/%/syn/synth.status

# -----------------------------------------------------------------------------
# Synthesis of one block, one run at a time
# -----------------------------------------------------------------------------

# The status file holds the exit code of synthesis, so that a block that
# fails here is reported with the others and does not stop the run.
$(PNR_DIR)/%/syn/synth.status: $(SYN_FILES) $(SYN_SDC)
	@mkdir -p $(@D)
	@rm -rf $(@D)/stages $(@D)/*.rpt $(@D)/*.v $@
	@status=0; \
	flock $(PNR_DIR)/.synth.lock env \
	  SYN_TOP="$(PNR_TOP_$*)" SYN_FILES="$(SYN_FILES)" SYN_DEFINES="$(PNR_DEFINES)" \
	  SYN_PARAMS="$(PNR_PARAMS_$*)" SYN_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" \
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_SDC="$(SYN_SDC)" SYN_OUT="$(@D)" \
	  SYN_THREADS="$(PNR_CORES)" SYN_EFFORT="$(SYN_EFFORT)" SYN_STAGES="$(@D)/stages" \
	  $(SYNTH) > $(@D)/synth.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then cp $(@D)/$(PNR_TOP_$*).v $(@D)/netlist.v || status=1; fi; \
	echo "status $$status" > $@; \
	if [ $$status -ne 0 ]; then \
	  tail -30 $(@D)/synth.log; echo "synthesis of $* failed"; \
	fi

# -----------------------------------------------------------------------------
# Layout of one block
# -----------------------------------------------------------------------------

# The status file holds the flow's exit code and run time, so that one failed
# block does not stop the others, and the report decides. The flow runs its
# steps one at a time whatever the outer make was given, because its side
# files are not declared as targets. It is called as make, not $(MAKE), so
# that a dry run of this Makefile does not start it.
$(PNR_DIR)/%/layout.status: $(PNR_DIR)/%/syn/synth.status syn/pnr/config.mk $(wildcard syn/pnr/*.tcl)
	@rm -rf $(PNR_DIR)/$*/flow $@
	@mkdir -p $(PNR_DIR)/$*/flow
	@grep -qx 'status 0' $< || { echo "status 1 seconds 0" > $@; echo "no layout of $*"; exit 0; }; \
	floorplan=$$(python3 syn/pnr/die_area.py $(PNR_DIR)/$*/syn/netlist.v $(PNR_DIR)/$*/syn/area.rpt \
	  $(PNR_UTILIZATION)) || { echo "status 1 seconds 0" > $@; exit 0; }; \
	eval "set -- $$floorplan"; \
	start=$$(date +%s); status=0; \
	MAKEFLAGS= make -j1 -C $(PNR_DIR)/$*/flow -f $(FLOW_HOME)/Makefile "$$@" \
	  DESIGN_CONFIG=$(PNR_SETTINGS_DIR)/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR)/$*/flow \
	  PNR_BLOCK=$* PNR_TOP=$(PNR_TOP_$*) PNR_NETLIST=$(CURDIR)/$(PNR_DIR)/$*/syn/netlist.v \
	  PNR_SDC=$(CURDIR)/$(SYN_SDC) PNR_SETTINGS_DIR=$(PNR_SETTINGS_DIR) \
	  NUM_CORES=$(PNR_CORES) $(PNR_FLOW_VARS) $(PNR_FLOW_STAGE) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || status=$$?; \
	echo "status $$status seconds $$(( $$(date +%s) - start ))" > $@; \
	if [ $$status -ne 0 ]; then echo "layout of $* failed (see $(PNR_DIR)/$*/flow.log)"; fi

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist with the RTL
# -----------------------------------------------------------------------------

PNR_ROUTED = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v

$(PNR_DIR)/%/eq.status: $(PNR_DIR)/%/layout.status
	@rm -f $@
	@status=0; \
	if [ -f $(call PNR_ROUTED,$*) ]; then \
	  $(EQUIV_CHECK) $(PNR_DIR)/$*/eq $(PNR_TOP_$*) $(call PNR_ROUTED,$*) \
	    $(PNR_DIR)/$*/syn/stages $(RTL_F) "$(PNR_DEFINES)" "$(PNR_PARAMS_$*)" \
	    "$(call PNR_CLOCKS,$*)" $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) || status=$$?; \
	else \
	  echo "no routed netlist for $*"; status=5; \
	fi; \
	echo "status $$status" > $@

# -----------------------------------------------------------------------------
# Entry points
# -----------------------------------------------------------------------------

pnr-layout: $(PNR_STATUS)

pnr-equiv: $(EQ_STATUS)

pnr: $(PNR_STATUS) $(EQ_STATUS)
	python3 syn/pnr/pnr_report.py --dir $(PNR_DIR) $(PNR_BLOCKS)

pnr-report:
	python3 syn/pnr/pnr_report.py --dir $(PNR_DIR) $(PNR_BLOCKS)

# -----------------------------------------------------------------------------
# Synthesized netlist of the reduced build in the simulator
# -----------------------------------------------------------------------------

NETLIST_DIR    := $(BUILD)/netlist
NETLIST_V      := $(BUILD)/syn/reduced/$(TOP).v
NETLIST_TEST   ?= test_smoke
NETLIST_MODELS := $(sort $(wildcard $(SYN_PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
                  $(SYN_PLATFORM_DIR)/verilog/stdcell/empty.v \
                  $(foreach m,$(SYN_MACROS),syn/models/$(m).sv)

# The netlist comes from make synth CFG=reduced, which also fails on a missed
# clock. The netlist is written before timing, so only its absence stops here.
$(NETLIST_V): $(SYN_FILES) $(SYN_SDC)
	$(MAKE) synth CFG=reduced || test -f $@

# Packages, cell and macro models, the netlist, then the testbench
$(NETLIST_DIR)/%.f: $(NETLIST_V)
	@mkdir -p $(@D)
	@printf '%s\n' rtl/kh_pkg.sv $(NETLIST_MODELS) $(NETLIST_V) $(NETLIST_TB_$*) > $@

NETLIST_TB_tb     := dv/tb/kh_tb.sv
NETLIST_TB_xcheck := dv/netlist/kh_xcheck_tb.sv

# One cocotb module through the top, the internal observation points left out
netlist-sim: $(NETLIST_DIR)/tb.f
	-$(SIM_COCOTB) $< $(TB_TOP) $(NETLIST_TEST) $(NETLIST_DIR)/$(NETLIST_TEST) $(SEED) \
	  $(SIM_NETLIST) $(call SIM_DEFINE,KH_CFG_REDUCED) $(call SIM_DEFINE,KH_TB_NETLIST) \
	  $(call SIM_DEFINE,KH_TB_CFG_FROM_REGISTER)
	python3 dv/check_results.py $(NETLIST_DIR)/$(NETLIST_TEST)/results.xml

# Every register starts unknown, and the run fails on any unknown control output
netlist-xcheck: $(NETLIST_DIR)/xcheck.f
	@mkdir -p $(NETLIST_DIR)/xcheck
	$(call SIM_SV,$<,kh_xcheck_tb,$(SEED)) $(SIM_NETLIST) $(call SIM_DEFINE,KH_CFG_REDUCED) \
	  > $(NETLIST_DIR)/xcheck/sim.log 2>&1 || { tail -30 $(NETLIST_DIR)/xcheck/sim.log; exit 1; }
	@grep -q '^XCHECK PASS' $(NETLIST_DIR)/xcheck/sim.log \
	  || { tail -30 $(NETLIST_DIR)/xcheck/sim.log; echo "X-check did not finish"; exit 1; }
	@grep '^XCHECK' $(NETLIST_DIR)/xcheck/sim.log
