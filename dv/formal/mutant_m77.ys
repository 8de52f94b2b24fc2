# Equivalence of the complex multiplier with operand copies with the deliberate fault m77, at the parameters of its users
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Pair the registers by name and prove every pair from the two cycles before it
# equiv_induct is left out, because it takes every pair as equal in the first cycles without proving it.
# Cells that both copies compute from the same inputs are merged first, so that only the changed
# logic needs a SAT call.
# Each parameter set is a design of its own, and equiv_status stops the script at the first that does not close.
# The pad's reset net is left unpaired, because the fault ties it to the other value and the pad never reads it.

# Prove the ingest lane's multiplier
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_cmul_parts.v gold/lsbf_cmul_copies.v
chparam -set A_W 17 -set B_W 18 -set STAGES 3 -set SAVED 0 lsbf_cmul_copies
prep -flatten -top lsbf_cmul_copies
rename -hide w:u_pad.rst_n
rename lsbf_cmul_copies gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_cmul_parts.v rtl/lsbf_cmul_copies.v
chparam -set A_W 17 -set B_W 18 -set STAGES 3 -set SAVED 0 lsbf_cmul_copies
prep -flatten -top lsbf_cmul_copies
rename -hide w:u_pad.rst_n
rename lsbf_cmul_copies gate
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

# Prove the rotator's multiplier
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_cmul_parts.v gold/lsbf_cmul_copies.v
chparam -set A_W 18 -set B_W 18 -set STAGES 3 -set SAVED 1 lsbf_cmul_copies
prep -flatten -top lsbf_cmul_copies
rename -hide w:u_pad.rst_n
rename lsbf_cmul_copies gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_cmul_parts.v rtl/lsbf_cmul_copies.v
chparam -set A_W 18 -set B_W 18 -set STAGES 3 -set SAVED 1 lsbf_cmul_copies
prep -flatten -top lsbf_cmul_copies
rename -hide w:u_pad.rst_n
rename lsbf_cmul_copies gate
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

# Prove a multiplier whose pad holds two stages
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_cmul_parts.v gold/lsbf_cmul_copies.v
chparam -set A_W 17 -set B_W 18 -set STAGES 5 -set SAVED 0 lsbf_cmul_copies
prep -flatten -top lsbf_cmul_copies
rename -hide w:u_pad.rst_n
rename lsbf_cmul_copies gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_cmul_parts.v rtl/lsbf_cmul_copies.v
chparam -set A_W 17 -set B_W 18 -set STAGES 5 -set SAVED 0 lsbf_cmul_copies
prep -flatten -top lsbf_cmul_copies
rename -hide w:u_pad.rst_n
rename lsbf_cmul_copies gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2
equiv_status -assert
