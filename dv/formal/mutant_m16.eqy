# Equivalence of the complex multiplier with the deliberate fault m16
# Make the faulty copy first: python3 dv/mutants.py apply m16
# Then run from this folder: eqy -d ../../build/formal/m16 mutant_m16.eqy

[gold]
read_verilog -sv ../../rtl/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 lsbf_cmul_parts
prep -top lsbf_cmul_parts

[gate]
read_verilog -sv ../../build/mutants/m16/rtl/lsbf_cmul_parts.v
chparam -set A_W 16 -set B_W 18 lsbf_cmul_parts
prep -top lsbf_cmul_parts

# One partition for the module, to avoid a run per bit
[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
