# Equivalence of the time base with the deliberate fault m120
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Read both designs
read_verilog -sv -Igold gold/lsbf_timebase.v
prep -flatten -top lsbf_timebase
rename lsbf_timebase gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_timebase.v
prep -flatten -top lsbf_timebase
rename lsbf_timebase gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Pair the registers by name and prove every pair from the two cycles before it
# equiv_induct is left out, because it takes every pair as equal in the first cycles without proving it.
# Cells that both copies compute from the same inputs are merged first, so that only the changed
# logic needs a SAT call.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2
equiv_status -assert
