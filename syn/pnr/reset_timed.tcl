# =============================================================================
# reset_timed.tcl  Reset paths timed once the reset net is buffered
# =============================================================================

# The constraints make the reset false into register data pins while its net
# is unbuffered. Placement has built its buffer tree by now.
unset_path_exceptions -from [get_ports i_rst_n] -to [all_registers -data_pins]
