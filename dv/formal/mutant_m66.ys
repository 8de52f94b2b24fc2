# Equivalence of the generator's request stage with the deliberate fault m66, at one beam
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Read both designs
read_verilog -sv -Igold gold/lsbf_coef_gen_req.v
chparam -set N_BEAM 1 lsbf_coef_gen_req
prep -flatten -top lsbf_coef_gen_req
rename lsbf_coef_gen_req gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_coef_gen_req.v
chparam -set N_BEAM 1 lsbf_coef_gen_req
prep -flatten -top lsbf_coef_gen_req
rename lsbf_coef_gen_req gate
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
