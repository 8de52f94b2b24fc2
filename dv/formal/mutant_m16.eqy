# Equivalence of the complex multiplier's partial products with the deliberate fault m16
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

[gold]
read_verilog -sv gold/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 lsbf_cmul_parts
prep -top lsbf_cmul_parts

[gate]
read_verilog -sv rtl/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 lsbf_cmul_parts
prep -top lsbf_cmul_parts

# One partition per module, to avoid a run per bit
[collect *]
group *

# Induction: a partition counts only when its induction step is proven
[strategy sat]
use sat
depth 5
