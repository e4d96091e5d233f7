# Hold repair after the clock tree

# Repair hold again without the default cap on new buffers. The clock
# uncertainty of the SDC also applies to hold, so most short paths need a
# delay cell, and the default cap of a fifth of the cells stops the repair
# with ends still missing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose

# Legalize the new cells
detailed_placement
check_placement -verbose
