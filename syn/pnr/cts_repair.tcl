# Timing repair after the clock tree with a larger buffer cap
#
# A unit whose macros outweigh its logic needs more hold buffers at the macro
# inputs than the flow's cap of a fifth of its instances, so its own repair in
# the clock tree step is skipped and this one runs with the same margins.
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  error "detailed placement after the timing repair failed: $msg"
}
check_placement -verbose
