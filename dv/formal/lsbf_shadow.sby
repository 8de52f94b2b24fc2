# Shadow bank ownership with the generator, the register windows and the beam state, at four
# elements, two beams, one tap and four CORDIC iterations

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. lsbf_delay.v lsbf_cordic.v lsbf_coef_gen_mul.v lsbf_coef_gen_geom.v lsbf_lagrange.v lsbf_coef_gen_txg.v lsbf_coef_gen_scale.v lsbf_coef_gen_req.v lsbf_coef_gen_chan.v lsbf_coef_gen.v lsbf_beam_state.v lsbf_regs_coef.v lsbf_regs_beam.v lsbf_beam_state_sva.sv lsbf_formal_sva.sv lsbf_shadow_formal.sv --top lsbf_shadow_formal
prep -top lsbf_shadow_formal

[files]
lsbf_defs_full.vh ../../rtl/lsbf_defs.vh
../../rtl/lsbf_regmap.vh
../../rtl/lsbf_delay.v
../../rtl/lsbf_cordic.v
../../rtl/lsbf_coef_gen_mul.v
../../rtl/lsbf_coef_gen_geom.v
../../rtl/lsbf_lagrange.v
../../rtl/lsbf_coef_gen_txg.v
../../rtl/lsbf_coef_gen_scale.v
../../rtl/lsbf_coef_gen_req.v
../../rtl/lsbf_coef_gen_chan.v
../../rtl/lsbf_coef_gen.v
../../rtl/lsbf_beam_state.v
../../rtl/lsbf_regs_coef.v
../../rtl/lsbf_regs_beam.v
../sva/lsbf_beam_state_sva.sv
../sva/lsbf_formal_sva.sv
lsbf_shadow_formal.sv

[file lsbf_defs.vh]
`ifndef LSBF_FORMAL_DEFS_VH
`define LSBF_FORMAL_DEFS_VH
`include "lsbf_defs_full.vh"
`undef LSBF_CORDIC_ITER
`define LSBF_CORDIC_ITER 4
`undef LSBF_GUARD_LEN
`define LSBF_GUARD_LEN 4
`undef LSBF_RST_LEN
`define LSBF_RST_LEN 4
`endif
