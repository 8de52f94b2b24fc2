# Equivalence of the navigation registers with the deliberate fault m112, at 16 masts
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Read both designs
read_verilog -sv -Igold gold/lsbf_regs_nav.v
chparam -set N_MAST 16 lsbf_regs_nav
prep -flatten -top lsbf_regs_nav
rename lsbf_regs_nav gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_regs_nav.v
chparam -set N_MAST 16 lsbf_regs_nav
prep -flatten -top lsbf_regs_nav
rename lsbf_regs_nav gate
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
