# AXI4-Lite slave: no request waits behind more than one of the other kind, and each response
# follows its register bus acknowledge

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DLSBF_BIND_AXIL_SLAVE -I. lsbf_axil_slave.v lsbf_formal_sva.sv --top lsbf_axil_slave
prep -top lsbf_axil_slave

[files]
../../rtl/lsbf_defs.vh
../../rtl/lsbf_regmap.vh
../../rtl/lsbf_axil_slave.v
../sva/lsbf_formal_sva.sv
