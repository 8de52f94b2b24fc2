# Solver arbiters: a beam that keeps requesting is granted within N_BEAM cycles, at four beams

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DLSBF_BIND_SOLVER_ARB -I. lsbf_solver_arb.v lsbf_formal_sva.sv --top lsbf_solver_arb
prep -top lsbf_solver_arb

[files]
../../rtl/lsbf_defs.vh
../../rtl/lsbf_solver_arb.v
../sva/lsbf_formal_sva.sv
