# Equivalence of the triangular solves with the deliberate fault m36, at four elements and one beam
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Read both designs
read_verilog -sv -Igold gold/lsbf_delay.v gold/lsbf_recip.v gold/lsbf_solver_beam_seq.v gold/lsbf_solver_arb.v gold/lsbf_solver_lane.v gold/lsbf_solver_divide.v gold/lsbf_solver_scale.v gold/lsbf_solver_final.v gold/lsbf_solver_solve.v dv/formal/lsbf_solver_solve_small.v
prep -flatten -top lsbf_solver_solve_small
memory_map
opt_clean
rename lsbf_solver_solve_small gold
design -stash gold
read_verilog -sv -Irtl rtl/lsbf_delay.v rtl/lsbf_recip.v rtl/lsbf_solver_beam_seq.v rtl/lsbf_solver_arb.v rtl/lsbf_solver_lane.v rtl/lsbf_solver_divide.v rtl/lsbf_solver_scale.v rtl/lsbf_solver_final.v rtl/lsbf_solver_solve.v dv/formal/lsbf_solver_solve_small.v
prep -flatten -top lsbf_solver_solve_small
memory_map
opt_clean
rename lsbf_solver_solve_small gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Pair the registers by name and prove every pair by induction
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
