# =============================================================================
# hold_repair.tcl  Hold repair past the flow's buffer limit
# =============================================================================

# The clock uncertainty counts against hold too, so nearly every register
# pair needs delay added. The flow's own pass stops at a fifth of the
# instance count in buffers, and this pass may add more. A pass that still
# stops at its limit leaves the rest to the repair after global routing.
set margin $::env(HOLD_SLACK_MARGIN)
if {[catch {repair_timing -hold -hold_margin $margin -max_buffer_percent 80 -verbose} message]} {
  puts "hold repair stopped: $message"
}
detailed_placement
check_placement -verbose
