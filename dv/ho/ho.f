+incdir+rtl
rtl/lsbf_timebase.v
rtl/lsbf_regs_ho.v
rtl/lsbf_ho_decide.v
rtl/lsbf_ho_window.v
rtl/lsbf_ho_roles.v
rtl/lsbf_ho_progress.v
rtl/lsbf_ho_resteer.v
rtl/lsbf_handover.v
dv/sva/lsbf_handover_sva.sv
dv/ho/tb_ho.sv
