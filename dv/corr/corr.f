+incdir+rtl
-f dv/macros/macros.f
rtl/lsbf_cordic.v
rtl/lsbf_recip.v
rtl/lsbf_ram_sp.v
rtl/lsbf_corr_mac.v
rtl/lsbf_corr_beam.v
rtl/lsbf_corr_elem.v
rtl/lsbf_corr_snap.v
rtl/lsbf_corr_lane.v
rtl/lsbf_corr_taps.v
rtl/lsbf_correlator.v
dv/sva/lsbf_ram_sva.sv
dv/sva/lsbf_correlator_sva.sv
dv/corr/tb_corr.sv
