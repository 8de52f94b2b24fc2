+incdir+rtl
rtl/lsbf_delay.v
rtl/lsbf_cmul_parts.v
rtl/lsbf_cmul.v
rtl/lsbf_cmul_copies.v
rtl/lsbf_csa_tree.v
rtl/lsbf_coef_bank.v
rtl/lsbf_tx_input.v
rtl/lsbf_tx_rotator.v
rtl/lsbf_tx_element.v
rtl/lsbf_spreader.v
dv/sva/lsbf_combiner_sva.sv
dv/sva/lsbf_spreader_sva.sv
dv/tx/tb_tx.sv
