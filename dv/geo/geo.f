+incdir+rtl
rtl/lsbf_delay.v
rtl/lsbf_cordic.v
rtl/lsbf_recip.v
rtl/lsbf_ram_sp.v
-f dv/macros/macros.f
rtl/lsbf_geo_mul.v
rtl/lsbf_geo_mul_share.v
rtl/lsbf_geo_round.v
rtl/lsbf_nav_input.v
rtl/lsbf_geo_extrap.v
rtl/lsbf_geo_range.v
rtl/lsbf_geo_beam.v
rtl/lsbf_geometry.v
rtl/lsbf_regs_nav.v
dv/geo/tb_geo.sv
dv/sva/lsbf_geometry_sva.sv
