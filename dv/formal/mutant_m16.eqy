# Equivalence of the complex multiplier with the deliberate fault m16
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

[gold]
read_verilog -sv gold/lsbf_cmul.v gold/lsbf_delay.v
chparam -set A_W 16 -set B_W 18 -set STAGES 2 lsbf_cmul
prep -top lsbf_cmul

[gate]
read_verilog -sv rtl/lsbf_cmul.v rtl/lsbf_delay.v
chparam -set A_W 16 -set B_W 18 -set STAGES 2 lsbf_cmul
prep -top lsbf_cmul

# One partition per module, to avoid a run per bit
[collect *]
group *

# Induction: a partition counts only when its induction step is proven
[strategy sat]
use sat
depth 5
