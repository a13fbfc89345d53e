# Timing repair after clock tree synthesis

# Lift the flow's cap on inserted buffers from a fifth of the cell count.
# Every input of the block needs about the clock's insertion delay in hold
# buffers, which on bry_lsm takes nearly as many buffers as it has cells.
repair_timing_helper -max_buffer_percent $::env(BRY_BUFFER_PERCENT)

# Legalize the new buffers
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after timing repair: $msg"
}
check_placement -verbose
