-f dv/sim.f
dv/tb/lsbf_axil_master.sv
dv/sinr/tb_sinr.sv
