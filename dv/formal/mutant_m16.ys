# Equivalence of the complex multiplier's partial products with the deliberate fault m16, at the default widths
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Read both designs
read_verilog -sv -Igold gold/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 lsbf_cmul_parts
prep -flatten -top lsbf_cmul_parts
rename lsbf_cmul_parts gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Pair the registers by name and prove every pair, by induction where a step alone does not close
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
