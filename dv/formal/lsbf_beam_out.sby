# Receive beam output: one sample per enabled port for every valid tag, across map changes, with
# a 16-bit time base

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DLSBF_BIND_BEAM_OUT -I. lsbf_beam_out.v lsbf_formal_sva.sv --top lsbf_beam_out
prep -top lsbf_beam_out

[files]
lsbf_defs_full.vh ../../rtl/lsbf_defs.vh
../../rtl/lsbf_beam_out.v
../sva/lsbf_formal_sva.sv

[file lsbf_defs.vh]
`ifndef LSBF_FORMAL_DEFS_VH
`define LSBF_FORMAL_DEFS_VH
`include "lsbf_defs_full.vh"
`undef LSBF_TS_W
`define LSBF_TS_W 16
`endif
