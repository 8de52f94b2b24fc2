# Equivalence of the ingest lane with the deliberate fault m98
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Read both designs
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_cmul_parts.v gold/lsbf_cmul_copies.v gold/lsbf_ingest_lane.v
prep -flatten -top lsbf_ingest_lane
rename lsbf_ingest_lane gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_cmul_parts.v rtl/lsbf_cmul_copies.v rtl/lsbf_ingest_lane.v
prep -flatten -top lsbf_ingest_lane
rename lsbf_ingest_lane gate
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
