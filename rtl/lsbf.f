+incdir+rtl
rtl/lsbf_delay.v
rtl/lsbf_cmul.v
rtl/lsbf_top.v
