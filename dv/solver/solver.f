+incdir+rtl
rtl/lsbf_delay.v
rtl/lsbf_ram_1r1w.v
rtl/lsbf_recip.v
rtl/lsbf_cordic_replay.v
rtl/lsbf_solver_gain.v
rtl/lsbf_solver_engine.v
rtl/lsbf_solver_setup.v
rtl/lsbf_solver_qr.v
rtl/lsbf_solver_scale.v
rtl/lsbf_solver_final.v
rtl/lsbf_solver_beam_seq.v
rtl/lsbf_solver_arb.v
rtl/lsbf_solver_lane.v
rtl/lsbf_solver_divide.v
rtl/lsbf_solver_solve.v
rtl/lsbf_solver.v
