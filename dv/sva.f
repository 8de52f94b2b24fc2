+incdir+rtl
dv/sva/lsbf_axil_sva.sv
dv/sva/lsbf_beam_state_sva.sv
dv/sva/lsbf_combiner_sva.sv
dv/sva/lsbf_ingest_sva.sv
dv/sva/lsbf_irq_sva.sv
dv/sva/lsbf_rx_out_sva.sv
dv/sva/lsbf_sequencer_sva.sv
dv/sva/lsbf_timebase_sva.sv
dv/sva/lsbf_ram_sva.sv
dv/sva/lsbf_spreader_sva.sv
dv/sva/lsbf_correlator_sva.sv
dv/sva/lsbf_coef_gen_sva.sv
dv/sva/lsbf_geometry_sva.sv
dv/sva/lsbf_handover_sva.sv
dv/sva/lsbf_tracker_sva.sv
dv/sva/lsbf_solver_sva.sv
dv/sva/lsbf_formal_sva.sv
dv/sva/lsbf_steer_sva.sv
