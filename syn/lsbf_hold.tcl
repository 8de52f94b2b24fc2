# Landshut-BF hold repair after the clock tree

# Finish the repair without the usual cap on buffers, with room for the
# feedthroughs that lose delay at the fast corner once routed
repair_timing -hold -hold_margin 30 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
