# =============================================================================
# power.tcl  Power of a netlist on a port dump, with gatesyn
# =============================================================================

# Inputs come from the environment, set by syn/power.mk:
#   POWER_TOP, POWER_NETLIST, POWER_SDC, POWER_LIBS (standard cells first,
#   macros last), POWER_VCD, POWER_SCOPE, POWER_OUT

foreach name {POWER_TOP POWER_NETLIST POWER_SDC POWER_LIBS POWER_VCD POWER_SCOPE POWER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "power.tcl: $name is not set"
    exit 1
  }
}

set_thread_count 2

# -----------------------------------------------------------------------------
# Netlist as written
# -----------------------------------------------------------------------------

set_design_rules -same_polarity
read_liberty $::env(POWER_LIBS)
read_verilog $::env(POWER_NETLIST)

# The dump has to be read before the netlist is linked as it stands
read_activity -scope $::env(POWER_SCOPE) -clock i_clk $::env(POWER_VCD)

link_design -as_written $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

set clock [lindex [all_clocks] 0]
set report [open $::env(POWER_OUT) w]
puts $report "period_ps [get_property $clock period]"
close $report

# Ten significant digits, so that the estimates of one dump on libraries
# with some cells' power taken out can be subtracted
report_power -digits 9 >> $::env(POWER_OUT)
