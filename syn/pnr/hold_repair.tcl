# =============================================================================
# hold_repair.tcl  Hold repair past the flow's buffer limit
# =============================================================================

# The hold uncertainty and the margin count against every register pair,
# so many of them need delay added. The flow's own pass stops at a fifth of the
# instance count in buffers, and this pass may add as many buffers as there
# are instances. What a pass at its limit leaves is repaired after global
# routing.
set margin $::env(HOLD_SLACK_MARGIN)
if {[catch {repair_timing -hold -hold_margin $margin -max_buffer_percent 100 -verbose} message]} {
  puts "hold repair stopped: $message"
}
detailed_placement
check_placement -verbose
