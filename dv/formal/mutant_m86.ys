# Equivalence of the coefficient generator with the deliberate fault m86, at four elements, one beam and one tap
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Read both designs
# The padded fallback flags above N_BEAM are left unpaired, because the fault sets them and only their
# read at the starting beam is compared.
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_cordic.v gold/lsbf_coef_gen_mul.v gold/lsbf_lagrange.v gold/lsbf_coef_gen_req.v gold/lsbf_coef_gen_chan.v gold/lsbf_coef_gen_scale.v gold/lsbf_coef_gen_txg.v gold/lsbf_coef_gen_geom.v gold/lsbf_coef_gen.v
chparam -set N_ELEM 4 -set N_BEAM 1 -set N_TAP 1 lsbf_coef_gen
prep -flatten -top lsbf_coef_gen
rename -hide w:u_req.cap_fallback
rename lsbf_coef_gen gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_cordic.v rtl/lsbf_coef_gen_mul.v rtl/lsbf_lagrange.v rtl/lsbf_coef_gen_req.v rtl/lsbf_coef_gen_chan.v rtl/lsbf_coef_gen_scale.v rtl/lsbf_coef_gen_txg.v rtl/lsbf_coef_gen_geom.v rtl/lsbf_coef_gen.v
chparam -set N_ELEM 4 -set N_BEAM 1 -set N_TAP 1 lsbf_coef_gen
prep -flatten -top lsbf_coef_gen
rename -hide w:u_req.cap_fallback
rename lsbf_coef_gen gate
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
