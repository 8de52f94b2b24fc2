+incdir+rtl
+incdir+dv/solver
-f dv/macros/macros.f
-f dv/solver/solver.f
dv/sva/lsbf_solver_sva.sv
dv/solver/tb_solver.sv
