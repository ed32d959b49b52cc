# The stock hold repair after the clock tree stops once its buffers reach a
# fifth of the design's cells, which the units with thousands of port bits
# (commit, bus interface, guest decoder) hit with hold still failing. We
# repair again without that cap, then legalize the added buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
