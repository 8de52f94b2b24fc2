+incdir+rtl
rtl/lsbf_trk_mul.v
rtl/lsbf_tracker.v
dv/sva/lsbf_tracker_sva.sv
dv/trk/tb_trk.sv
