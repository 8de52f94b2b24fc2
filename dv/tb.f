+incdir+dv/tb
dv/tb/lsbf_tb_log.sv
dv/tb/lsbf_tb_auto_mon.sv
dv/tb/lsbf_axil_master.sv
dv/tb/lsbf_array_model.sv
dv/tb/lsbf_beam_sink.sv
dv/tb/lsbf_modem_source.sv
dv/tb/lsbf_nav_driver.sv
dv/tb/tb_lsbf.sv
-f dv/sva.f
