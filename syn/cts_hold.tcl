# HOLD REPAIR AFTER CLOCK TREE
# Hold is repaired once more with a larger share of new buffers. Macro clock
# pins are reached well before the flops that their outputs feed, so every
# read path misses hold by about the skew, and the first repair stops at its
# default buffer share with endpoints still failing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose

set result [catch { detailed_placement } message]
if { $result != 0 } {
    error "detailed placement after hold repair failed: $message"
}
check_placement -verbose
