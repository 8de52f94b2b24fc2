# Equivalence of the 1R1W RAM wrapper with the deliberate fault m31
# make mutants-eqy lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

[gold]
read_verilog -sv -lib dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v dv/macros/fakeregfile_128x64.v
read_verilog -sv gold/lsbf_ram_1r1w.v dv/formal/lsbf_ram_1r1w_sizes.v
prep -top lsbf_ram_1r1w_sizes

[gate]
read_verilog -sv -lib dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v dv/macros/fakeregfile_128x64.v
read_verilog -sv rtl/lsbf_ram_1r1w.v dv/formal/lsbf_ram_1r1w_sizes.v
prep -top lsbf_ram_1r1w_sizes

# One partition per module, to avoid a run per bit
[collect *]
group *

# Induction: a partition counts only when its induction step is proven
[strategy sat]
use sat
depth 5
