# Landshut-BF constraints before placement

source [file join [file dirname [info script]] lsbf.sdc]

# The reset net has no buffer tree until placement, so it is timed only after
# the tree is built
set_false_path -from [get_ports rst_n]
