# Hold repair after clock tree synthesis

log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 80 -verbose

# Legalize the new buffers
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after hold repair: $msg"
}
check_placement -verbose
