# Hold repair without a buffer limit

# Repair hold again with no cap on the buffer count. Every input bit that
# goes straight into a register needs hold buffers against the minimum input
# delay, which can exceed the flow's usual limit of a fifth of the cells.
puts "repair_hold: repairing the hold paths left after clock tree synthesis"
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
