# Landshut-BF constraints before placement

source [file join [file dirname [info script]] lsbf.sdc]

# Synthesis builds every path to its own layout estimate and trades the rest
# for area, so products and wide sums come out just fast enough. A setup margin
# of 300 ps keeps room for clock skew and for the buffering that placement adds.
set_clock_uncertainty -setup 300 [get_clocks clk]
