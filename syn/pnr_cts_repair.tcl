# Repair after clock tree synthesis with a higher buffer limit, in place of the flow's own
estimate_parasitics -placement
repair_timing_helper -max_buffer_percent $::env(HOLD_BUFFERS)
detailed_placement
check_placement -verbose
