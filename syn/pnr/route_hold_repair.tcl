# =============================================================================
# route_hold_repair.tcl  Hold repair on the extracted routed layout
# =============================================================================

# Runs after detailed routing. Where the extracted layout still misses hold,
# hold buffers are added and only the nets that moved are routed again.

set margin $::env(ROUTE_HOLD_SLACK_MARGIN)
set spef   $::env(RESULTS_DIR)/5_2_route_hold.spef

# The timer takes extracted parasitics only from a SPEF file
proc load_extracted {spef} {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
}

set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
load_extracted $spef

set hold [worst_slack -min]
puts [format "routed hold slack %.1f" $hold]

if {$hold < 0} {
  global_route -start_incremental
  repair_timing -hold -hold_margin $margin -max_buffer_percent 10 -verbose
  detailed_placement
  check_placement -verbose
  global_route -end_incremental

  # Same arguments and report files as the flow's own route, so the DRC
  # report of the block is the one of this route
  detailed_route {*}$::all_args

  load_extracted $spef
  puts [format "routed hold slack after repair %.1f" [worst_slack -min]]
}

file delete $spef
