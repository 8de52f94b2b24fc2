+incdir+rtl
rtl/lsbf_delay.v
rtl/lsbf_cordic.v
rtl/lsbf_coef_gen_mul.v
rtl/lsbf_coef_gen_geom.v
rtl/lsbf_lagrange.v
rtl/lsbf_coef_gen_txg.v
rtl/lsbf_coef_gen_scale.v
rtl/lsbf_coef_gen_req.v
rtl/lsbf_coef_gen_chan.v
rtl/lsbf_coef_gen.v
dv/sva/lsbf_coef_gen_sva.sv
dv/gen/tb_coef_gen.sv
