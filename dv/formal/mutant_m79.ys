# Equivalence of the complex multiplier's partial products with the deliberate fault m79, at the parameters of its users
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Pair the registers by name and prove every pair from the two cycles before it
# equiv_induct is left out, because it takes every pair as equal in the first cycles without proving it.
# Cells that both copies compute from the same inputs are merged first, so that only the changed
# logic needs a SAT call.
# Each parameter set is a design of its own, and equiv_status stops the script at the first that does not close.

# Prove the parts of the combiner and the transmit rotator
read_verilog -sv -Igold gold/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 -set A_COPIES 0 -set SAVED 0 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 -set A_COPIES 0 -set SAVED 0 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2
equiv_status -assert
design -reset

# Prove the parts of the transmit element's multipliers
read_verilog -sv -Igold gold/lsbf_cmul_parts.v
chparam -set A_W 18 -set B_W 18 -set A_COPIES 0 -set SAVED 0 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_cmul_parts.v
chparam -set A_W 18 -set B_W 18 -set A_COPIES 0 -set SAVED 0 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2
equiv_status -assert
design -reset

# Prove the parts of the ingest lane
read_verilog -sv -Igold gold/lsbf_cmul_parts.v
chparam -set A_W 17 -set B_W 18 -set A_COPIES 1 -set SAVED 0 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_cmul_parts.v
chparam -set A_W 17 -set B_W 18 -set A_COPIES 1 -set SAVED 0 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2
equiv_status -assert
design -reset

# Prove the parts of the rotator
read_verilog -sv -Igold gold/lsbf_cmul_parts.v
chparam -set A_W 18 -set B_W 18 -set A_COPIES 1 -set SAVED 1 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_cmul_parts.v
chparam -set A_W 18 -set B_W 18 -set A_COPIES 1 -set SAVED 1 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2
equiv_status -assert
